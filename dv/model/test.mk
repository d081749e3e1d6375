TESTS += model

.PHONY: test-model

test-model:
	@python3 dv/model/test_model.py
