# Commands of the simulator, synthesis, layout and equivalence tools. The rest of the
# build names only the variables below.

# Every run starts the device under test from a random state, then resets it. Each run is
# held to one core by tools/sim_run.py, because a run on every core costs far more processor time.
SIM_TEMPLATE := python3 $(CURDIR)/tools/sim_run.py {work} -F {filelist} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} {args}

ELAB := gatesyn lint --rules chip --no-latches

SYNTH := gatesyn
LAYOUT := laypnr
EQUIV := eqcheck

SYNTH_SCRIPT := tools/synth.tcl
# $(call synth_run,OUT,SIZE[,TOP,FILELIST,SIZE_DEFINE]), the anode block by default
synth_run = LIA_ROOT=$(CURDIR) LIA_OUT=$(1) LIA_SIZE=$(2) LIA_TOP=$(or $(3),lia_alct) \
	LIA_FILELIST=$(or $(4),rtl/lia_alct.f) LIA_SIZE_DEFINE=$(or $(5),LIA_NUM_SLICES) \
	LIA_THREADS=$(JOBS) TMPDIR=/tmp gatesyn $(SYNTH_SCRIPT)
