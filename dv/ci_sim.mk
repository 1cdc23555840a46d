# Simulator of each test in CI. A unit test builds in seconds under the default simulator and in up to
# several minutes under Verilator with coverage, while the top-level tests share three builds of the
# design and run about four times faster under Verilator, so the unit tests run under the default
# simulator and the top-level tests under Verilator, whose coverage data the coverage step reads.
CI_SIM2_TESTS = $(filter-out top_%,$(TESTS))
