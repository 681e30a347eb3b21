# Slot engine capture valid reset to one

# Read the slot engine on its own with free inputs, because the capture
# registers and the beat count that gates them all sit inside it

[gold]
read_slang --keep-hierarchy -f gold.f --top lmc_slot_engine -I gold

[gate]
read_slang --keep-hierarchy -f gate.f --top lmc_slot_engine -I gate

# Keep the read side and free every other submodule
[script]
hierarchy -top lmc_slot_engine
blackbox =* %% =lmc_slot_engine %d =lmc_slot_read* %d
prep -top lmc_slot_engine
flatten
opt_clean -purge

# Put the valid, the expected beats and the beat count of the capture in one partition
[match *]
gold-nomatch *capture_valid_q*
gold-nomatch *capture_expect_q*
gold-nomatch *capture_beats*
gold-nomatch *read_expect*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
