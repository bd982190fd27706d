# line, branch and cover point coverage of the RTL, measured with Verilator on the test list

.PHONY: coverage

# The chamber testbench runs the anode, cathode and correlator RTL that their own testbenches measure,
# and a Verilator build of its full-size blocks would cost many processor-minutes, so coverage leaves
# it out.
COVERAGE_LEAVE_OUT ?= tb_chamber

# The runs with the memories built from the layout's RAM macros check at the ports that the macro build
# of lia_ram_sp behaves as its flop build. Each of their two sets of definitions would cost one more
# Verilator build of the anode testbench, about 800 processor-seconds, so coverage leaves them out, and
# the macro branch of lia_ram_sp is not in the line and branch figures.
COVERAGE_LEAVE_OUT_DEFINES ?= LIA_ASAP7_MACROS

# The wall-clock limit only guards against a hung run, because each testbench's cycle watchdog ends a
# run that goes on too long. In CI the coverage runs share the cores with the tests and mutants, and a
# Verilator run of about 520 processor-seconds once went past the 1200 s default there, so it is 3600 s.
COVERAGE_ARGS = --build $(BUILD)/coverage --jobs $(JOBS) --timeout 3600 $(TB_FILELISTS) $(TB_BLOCKS) \
	$(addprefix --leave-out ,$(COVERAGE_LEAVE_OUT)) $(addprefix --leave-out-define ,$(COVERAGE_LEAVE_OUT_DEFINES))

coverage:
	python3 dv/coverage/coverage.py $(COVERAGE_ARGS) --only '$(ONLY)'
