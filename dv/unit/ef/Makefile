# ============================================================================
# Makefile : error former and monitor unit test on its own
# ============================================================================

include ef.mk

.DEFAULT_GOAL := ef-test
