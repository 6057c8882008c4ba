# read after a unit testbench's own Makefile: adds coverage to its Verilator
# flags and names the configurations that `make coverage` runs one by one
FLAGS += --coverage-line --coverage-user
VERILATOR_FLAGS += --coverage-line --coverage-user

.PHONY: coverage-configs
coverage-configs:
	@echo $(or $(CONFIGS),run)
