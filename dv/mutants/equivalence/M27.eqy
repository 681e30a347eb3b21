# Register response error flag reset to one

[gold]
read_slang --keep-hierarchy -f gold.f --top lmc_top -I gold

[gate]
read_slang --keep-hierarchy -f gate.f --top lmc_top -I gate

# Keep the register block and the APB crossing with its synchronizers
[script]
hierarchy -top lmc_top
blackbox =* %% =lmc_top %d =lmc_regs$* %d =lmc_apb_cdc$* %d =lmc_sync$* %d
prep -top lmc_top
flatten
opt_clean -purge

# Model the core and APB clocks as free inputs, each flop sampling on its own clock
clk2fflogic

# Put the flag, the acknowledge and its path to the APB side in one partition
[match *]
gold-nomatch *error_q*
gold-nomatch *ack_q*
gold-nomatch *regs_cdc_error*
gold-nomatch *regs_cdc_ack*
gold-nomatch *u_ack_sync*
gold-nomatch *regs_apb_ack*
gold-nomatch *u_core_alive_sync*
gold-nomatch *core_apb_alive*
gold-nomatch *apb_finish*
gold-nomatch *apb_abort*
gold-nomatch *apb_launch*
gold-nomatch *apb_refuse*

[strategy sat]
use sat
depth 5

# Induction cannot reach the invariant that a raised acknowledge follows a load of the flag, so PDR finds it
[strategy sby]
use sby
depth 8
engine abc pdr
