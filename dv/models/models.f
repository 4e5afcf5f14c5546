dv/models/lx_tb_points_pkg.sv
dv/models/lx_pmic_model.sv
dv/models/lx_clkc_model.sv
dv/models/lx_chan_train.sv
dv/models/lx_chan_model.sv
