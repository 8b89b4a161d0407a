# Sorting network proofs over all 0-1 inputs
SORT_PROOFS := mfb_oem_sort32 mfb_bitonic_sort4 mfb_bitonic_sort16 mfb_bitonic_merge4 mfb_bitonic_merge16

.PHONY: formal-sort
formal-sort:
	$(call run_checks,$(addprefix formal-,$(SORT_PROOFS)))

# Coincidence stage: list order in each mode, judgement after the completing passes, and the
# cover jobs that show both are reached
COIN_PROOFS := mfb_coin_order mfb_coin_order_off mfb_coin_judge mfb_coin_cover mfb_coin_forced

.PHONY: formal-coin
formal-coin:
	$(call run_checks,$(addprefix formal-,$(COIN_PROOFS)))
