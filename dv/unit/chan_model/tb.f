rtl/lx_pkg.sv
-f dv/models/models.f
dv/unit/chan_model/tb_chan_model.sv
