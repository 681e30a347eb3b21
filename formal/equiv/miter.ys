# Build the miter of the two flattened tops and write it as an AIGER file
read_rtlil gold.il
read_rtlil gate.il
async2sync
miter -equiv -flatten gold gate miter
hierarchy -top miter

# Give every x constant a free value of its own on each side, so that a proof
# covers every resolution of them
setundef -undriven -anyseq
opt -fast
techmap
setundef -anyseq
opt -fast
dffunmap

# Start every flop at zero on both sides, as sat -set-init-zero does
zinit -all
aigmap
opt_clean
stat
write_aiger -zinit -map miter.aim miter.aig
