# ============================================================================
# refattrib.mk : self-test of the model's downstream write attribution
# ============================================================================

REFATTRIB_BUILD := $(BUILD_DIR)/refattrib
UNIT_TESTS      += test-refattrib

$(REFATTRIB_BUILD)/hic_ref_attrib_test: dv/ref/hic_ref_attrib_test.c dv/ref/hic_ref.c \
                                         dv/ref/hic_ref.h dv/ref/hic_ref_lz4.c dv/ref/hic_ref_lz4.h
	@mkdir -p $(@D)
	cc -std=c99 -D_DEFAULT_SOURCE -O2 -Wall -Wextra -Idv/ref \
	  -I$(TB_VLT_ROOT)/include/vltstd \
	  -o $@ dv/ref/hic_ref_attrib_test.c -llz4

.PHONY: test-refattrib
test-refattrib: $(REFATTRIB_BUILD)/hic_ref_attrib_test
	@$(REFATTRIB_BUILD)/hic_ref_attrib_test
