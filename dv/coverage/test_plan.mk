# Test plan against the test list, the make targets and the cover points

.PHONY: check-test-plan

check-test-plan:
	@echo "check-test-plan: doc/test_plan.rst against dv/testlist.txt, the make targets and dv/bind/*_cover.sv"
	python3 dv/coverage/check_test_plan.py --plan doc/test_plan.rst --tests dv/testlist.txt \
		--covers 'dv/bind/hl_*_cover.sv' --makefile Makefile
