# Commands of the simulator, synthesis, layout and equivalence tools. The rest of the
# build names only the variables below.

# every run starts the device under test from a random state, then resets it
SIM_TEMPLATE := poppy sim -F {filelist} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} {args}

ELAB := gatesyn lint --rules chip --no-latches

SYNTH := gatesyn
LAYOUT := laypnr
EQUIV := eqcheck

SYNTH_SCRIPT := tools/synth.tcl
synth_run = LIA_ROOT=$(CURDIR) LIA_OUT=$(1) LIA_NUM_SLICES=$(2) LIA_THREADS=$(JOBS) \
	TMPDIR=/tmp gatesyn $(SYNTH_SCRIPT)
