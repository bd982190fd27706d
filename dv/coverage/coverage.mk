# line, branch and cover point coverage of the RTL, measured with Verilator on the test list

.PHONY: coverage

coverage:
	python3 dv/coverage/coverage.py --build $(BUILD)/coverage --jobs $(JOBS) \
	  $(TB_FILELISTS) $(TB_BLOCKS) --only '$(ONLY)'
