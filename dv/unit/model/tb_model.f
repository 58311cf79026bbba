dv/model/bn_ref_pkg.sv
dv/unit/model/tb_model.sv
