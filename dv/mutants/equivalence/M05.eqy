# Slot write line flag reset to one

# Read the queue at the reduced size, because at 64 entries its merge logic is one
# partition too large for the solver. The flops of the argument do not depend on the depth.

[gold]
read_slang --keep-hierarchy -f gold.f --top lmc_top -I gold -G RD_ENTRIES=16 -G WR_ENTRIES=16

[gate]
read_slang --keep-hierarchy -f gate.f --top lmc_top -I gate -G RD_ENTRIES=16 -G WR_ENTRIES=16

# Keep the queue and the slot engine's write side, and free every other unit
[script]
hierarchy -top lmc_top
blackbox =* %% =lmc_top %d =lmc_cmd_queue$* %d =lmc_slot_engine$* %d =lmc_slot_write$* %d =lmc_slot_ring$* %d
prep -top lmc_top
flatten
opt_clean -purge

# Put the flag and the queue's line valid in one partition
[match *]
gold-nomatch *line_pending_q*
gold-nomatch *wline_valid_q*
gold-nomatch *queue_slot_wline*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
