# line, branch and cover point coverage of the RTL, measured with Verilator on the test list

.PHONY: coverage

# The chamber testbench runs the anode, cathode and correlator RTL that their own testbenches measure,
# and a Verilator build of its full-size blocks would cost many processor-minutes, so coverage leaves
# it out.
COVERAGE_LEAVE_OUT ?= tb_chamber

# runs with the layout's RAM macros, left out for their builds (doc/verification.rst, "Running")
COVERAGE_LEAVE_OUT_DEFINES ?= LIA_ASAP7_MACROS

# The wall-clock limit only guards against a hung run, because each testbench's cycle watchdog ends a
# run that goes on too long. In CI the coverage runs share the cores with the tests and mutants, and a
# Verilator run of about 520 processor-seconds once went past the 1200 s default there, so it is 3600 s.
# The build limit guards the same way. The full-size anode build took 1,311 s in CI on eight cores and went
# past the 1500 s default on two, so it is 3600 s too.
COVERAGE_ARGS = --build $(BUILD)/coverage --jobs $(JOBS) --timeout 3600 --build-timeout 3600 $(TB_FILELISTS) $(TB_BLOCKS) \
	$(addprefix --leave-out ,$(COVERAGE_LEAVE_OUT)) $(addprefix --leave-out-define ,$(COVERAGE_LEAVE_OUT_DEFINES))

coverage:
	python3 dv/coverage/coverage.py $(COVERAGE_ARGS) --only '$(ONLY)'
