# Sorting network proofs over all 0-1 inputs
SORT_PROOFS := mfb_oem_sort32 mfb_bitonic_sort4 mfb_bitonic_sort16 mfb_bitonic_merge4 mfb_bitonic_merge16

.PHONY: formal-sort
formal-sort:
	$(call run_checks,$(addprefix formal-,$(SORT_PROOFS)))
