# Link request layer and slice-to-link crossbar unit tests
include dv/tests/link/tests.mk
