[options]
mode prove
timeout 1500

[engines]
abc pdr

[script]
read_slang --top lx_sched_formal lx_pkg.sv lx_sched_pkg.sv lx_cfg_if.sv lx_seq_if.sv lx_chunk_if.sv lx_cand_if.sv lx_sched_admit.sv lx_sched_queue.sv lx_sched_rank.sv lx_sched_mode.sv lx_sched_select.sv lx_sched.sv lx_sched_prove.sv lx_sched_formal.sv
prep -top lx_sched_formal

[files]
../../rtl/lx_pkg.sv
../../rtl/lx_sched_pkg.sv
../../rtl/lx_cfg_if.sv
../../rtl/lx_seq_if.sv
../../rtl/lx_chunk_if.sv
../../rtl/lx_cand_if.sv
../../rtl/lx_sched_admit.sv
../../rtl/lx_sched_queue.sv
../../rtl/lx_sched_rank.sv
../../rtl/lx_sched_mode.sv
../../rtl/lx_sched_select.sv
../../rtl/lx_sched.sv
lx_sched_prove.sv
lx_sched_formal.sv
