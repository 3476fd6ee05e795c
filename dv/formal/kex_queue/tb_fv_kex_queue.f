+incdir+rtl/include
rtl/kex/kd_kex_queue.v
dv/formal/kex_queue/tb_fv_kex_queue.sv
dv/formal/kex_queue/kd_fv_kex_queue_sva.sv
