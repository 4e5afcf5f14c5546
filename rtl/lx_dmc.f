rtl/lx_pkg.sv
rtl/lx_sched_pkg.sv
rtl/lx_fsc_pkg.sv
rtl/lx_cfg_if.sv
rtl/lx_seq_if.sv
rtl/lx_chunk_if.sv
rtl/lx_cand_if.sv
rtl/lx_cmd_if.sv
rtl/lx_wbuf_if.sv
rtl/lx_rret_if.sv
rtl/lx_ref_if.sv
rtl/lx_dly_if.sv
rtl/lx_axi_port.sv
rtl/lx_sched.sv
rtl/lx_bank.sv
rtl/lx_phyif.sv
rtl/lx_refresh.sv
rtl/lx_optab.sv
rtl/lx_fsc.sv
rtl/lx_optab_tab.sv
rtl/lx_optab_dly.sv
rtl/lx_optab_regs.sv
rtl/lx_fsc_hs.sv
rtl/lx_fsc_pwr.sv
rtl/lx_fsc_dvfs.sv
rtl/lx_fsc_cmd.sv
rtl/lx_fsc_init.sv
rtl/lx_fsc_chg.sv
rtl/lx_fsc_peer.sv
rtl/lx_fsc_clock.sv
rtl/lx_fsc_result.sv
rtl/lx_fsc_trn.sv
rtl/lx_phyif_wr.sv
rtl/lx_phyif_rd.sv
rtl/lx_bank_timer.sv
rtl/lx_bank_timer_group.sv
rtl/lx_bank_timers.sv
rtl/lx_bank_machine.sv
rtl/lx_bank_pick.sv
rtl/lx_bank_issue.sv
rtl/lx_sync.sv
rtl/lx_ram_1r1w.sv
rtl/lx_axi_port_fifo.sv
rtl/lx_axi_port_map.sv
rtl/lx_axi_port_burst.sv
rtl/lx_axi_port_wr.sv
rtl/lx_axi_port_wchunk.sv
rtl/lx_axi_port_rsplit.sv
rtl/lx_axi_port_rob.sv
rtl/lx_sched_admit.sv
rtl/lx_sched_queue.sv
rtl/lx_sched_rank.sv
rtl/lx_sched_mode.sv
rtl/lx_sched_select.sv
rtl/lx_dmc.sv
