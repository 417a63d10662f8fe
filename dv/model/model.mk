# Reference model self-tests

.PHONY: test-model

test-model:
	@echo "test-model: model self-tests"
	python3 dv/model/test_model.py
