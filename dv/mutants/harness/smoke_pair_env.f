-f dv/formal/kex_slots/smoke_kex_slots.f
dv/mutants/harness/kd_pair_env_sva.sv
