# Polite refresh gap load compared with greater or equal

# Read the refresh issue module on its own with free inputs, because the fault
# is local to it and an equivalence there holds in every instance

[gold]
read_slang --keep-hierarchy -f gold.f --top lmc_sched_refresh -I gold

[gate]
read_slang --keep-hierarchy -f gate.f --top lmc_sched_refresh -I gate

[script]
hierarchy -top lmc_sched_refresh
prep -top lmc_sched_refresh
flatten
opt_clean -purge

# Prove the module as one partition
# Matched nets split it into about 950 one-bit partitions, whose solver start-up
# alone takes most of half an hour. The whole module is small enough for one run.
[partition *]
merge *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
