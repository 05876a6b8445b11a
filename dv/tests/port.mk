# Port adapter and port-side crossbar unit tests, on both builds
TESTS += port_unit port_unit_small
port_unit.command = $(MAKE) --no-print-directory -C dv/tests/port test BUILD=$(CURDIR)/$(TEST_OUT)/port_unit/build
port_unit.timeout := 900
port_unit_small.command = $(MAKE) --no-print-directory -C dv/tests/port test-small BUILD=$(CURDIR)/$(TEST_OUT)/port_unit_small/build
port_unit_small.timeout := 900
