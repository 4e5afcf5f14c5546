+incdir+dv/unit/bank
rtl/lx_pkg.sv
rtl/lx_cfg_if.sv
rtl/lx_seq_if.sv
rtl/lx_cand_if.sv
rtl/lx_cmd_if.sv
rtl/lx_ref_if.sv
rtl/lx_bank_timer.sv
rtl/lx_bank_timer_group.sv
rtl/lx_bank_timers.sv
rtl/lx_bank_machine.sv
rtl/lx_bank_pick.sv
rtl/lx_bank_issue.sv
rtl/lx_bank.sv
rtl/chk/lx_chk_arm.sv
rtl/chk/lx_bank_chk.sv
dv/unit/bank/tb_bank.sv
