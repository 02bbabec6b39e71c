# Model self-tests. Each is a pure C++ program that prints PASS or FAIL.

UNIT_TESTS += selftest_tx_bits
selftest_tx_bits_TOP :=
selftest_tx_bits_CPP := dv/model/selftest_tx_bits.cpp
selftest_tx_bits_MODEL := yes
selftest_tx_bits_RUNS := +seed=1 +seed=2
