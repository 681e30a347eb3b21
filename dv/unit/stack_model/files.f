rtl/lmc_pkg.sv
dv/tb/lmc_stack_model.sv
dv/unit/stack_model/tb_stack_model.sv
