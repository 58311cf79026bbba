+incdir+rtl/include
-f rtl/common/common.f
rtl/router/bn_input_unit.v
rtl/checkers/bn_fifo_chk.sv
rtl/checkers/bn_input_unit_chk.sv
dv/unit/input_unit/tb_input_unit_port.sv
dv/unit/input_unit/tb_input_unit.sv
