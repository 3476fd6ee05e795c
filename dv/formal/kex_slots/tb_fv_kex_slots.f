+incdir+rtl/include
rtl/kex/kd_kex_queue.v
rtl/kex/kd_kex_port.v
rtl/kex/kd_kex_slots.v
dv/formal/kex_slots/tb_fv_kex_slots.sv
dv/formal/kex_slots/kd_fv_kex_slots_sva.sv
