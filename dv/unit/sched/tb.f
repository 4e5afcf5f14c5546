rtl/lx_pkg.sv
rtl/lx_sched_pkg.sv
rtl/lx_cfg_if.sv
rtl/lx_seq_if.sv
rtl/lx_chunk_if.sv
rtl/lx_cand_if.sv
rtl/lx_sched_admit.sv
rtl/lx_sched_queue.sv
rtl/lx_sched_rank.sv
rtl/lx_sched_mode.sv
rtl/lx_sched_select.sv
rtl/lx_sched.sv
rtl/chk/lx_chk_arm.sv
rtl/chk/lx_sched_chk.sv
dv/unit/sched/tb_sched.sv
