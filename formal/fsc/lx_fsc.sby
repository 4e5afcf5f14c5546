[options]
mode prove
timeout 1500

[engines]
abc pdr

[script]
read_slang --top lx_fsc_formal lx_pkg.sv lx_fsc_pkg.sv lx_cfg_if.sv lx_seq_if.sv lx_sync.sv lx_fsc_hs.sv lx_fsc_pwr.sv lx_fsc_dvfs.sv lx_fsc_cmd.sv lx_fsc_init.sv lx_fsc_chg.sv lx_fsc_peer.sv lx_fsc_clock.sv lx_fsc_result.sv lx_fsc_trn.sv lx_fsc.sv lx_fsc_formal.sv
prep -top lx_fsc_formal

[files]
../../rtl/lx_pkg.sv
../../rtl/lx_fsc_pkg.sv
../../rtl/lx_cfg_if.sv
../../rtl/lx_seq_if.sv
../../rtl/lx_sync.sv
../../rtl/lx_fsc_hs.sv
../../rtl/lx_fsc_pwr.sv
../../rtl/lx_fsc_dvfs.sv
../../rtl/lx_fsc_cmd.sv
../../rtl/lx_fsc_init.sv
../../rtl/lx_fsc_chg.sv
../../rtl/lx_fsc_peer.sv
../../rtl/lx_fsc_clock.sv
../../rtl/lx_fsc_result.sv
../../rtl/lx_fsc_trn.sv
../../rtl/lx_fsc.sv
lx_fsc_formal.sv
