# Commands of the simulator, synthesis, layout and equivalence tools. The rest of the
# build names only the variables below.

# every run starts the device under test from a random state, then resets it
SIM_TEMPLATE := poppy sim -F {filelist} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} {args}

ELAB := gatesyn lint --rules chip --no-latches

SYNTH := gatesyn
LAYOUT := laypnr
EQUIV := eqcheck
