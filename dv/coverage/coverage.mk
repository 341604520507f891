# Merged line, branch and cover-point coverage of the unit and top-level tests

.PHONY: coverage

coverage:
	@dv/coverage/run.sh
