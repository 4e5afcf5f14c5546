rtl/lx_pkg.sv
rtl/lx_fsc_pkg.sv
rtl/lx_cfg_if.sv
rtl/lx_seq_if.sv
rtl/lx_sync.sv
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
rtl/lx_fsc.sv
rtl/chk/lx_chk_arm.sv
rtl/chk/lx_fsc_chk.sv
dv/unit/fsc/fsc_env.sv
dv/unit/fsc/fsc_device.sv
dv/unit/fsc/tb_fsc.sv
