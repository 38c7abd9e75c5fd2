# ============================================================================
# lz4ref.mk : self-test of the compressor reference model
# ============================================================================

LZ4REF_BUILD := $(BUILD_DIR)/lz4ref
UNIT_TESTS   += test-lz4ref

$(LZ4REF_BUILD)/hic_ref_lz4_test: dv/ref/hic_ref_lz4_test.c dv/ref/hic_ref_lz4.c dv/ref/hic_ref_lz4.h
	@mkdir -p $(@D)
	cc -std=c99 -O2 -Wall -Wextra -Idv/ref -o $@ dv/ref/hic_ref_lz4_test.c dv/ref/hic_ref_lz4.c -llz4

.PHONY: test-lz4ref
test-lz4ref: $(LZ4REF_BUILD)/hic_ref_lz4_test
	@$(LZ4REF_BUILD)/hic_ref_lz4_test
