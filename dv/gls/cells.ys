# Simulation models of the standard cells, taken from the functions in the PDK libraries
read_liberty -ignore_miss_func asap7sc7p5t_AO_RVT_TT.lib
read_liberty -ignore_miss_func asap7sc7p5t_INVBUF_RVT_TT.lib
read_liberty -ignore_miss_func asap7sc7p5t_OA_RVT_TT.lib
read_liberty -ignore_miss_func asap7sc7p5t_SIMPLE_RVT_TT.lib
read_liberty -ignore_miss_func asap7sc7p5t_SEQ_RVT_TT.lib
proc
opt_clean
write_verilog -noattr cells.v
