# Common library unit tests
include dv/tests/common/tests.mk
