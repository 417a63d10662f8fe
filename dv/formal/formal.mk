# Proofs

.PHONY: formal

formal: formal-cap formal-coarse formal-merge formal-dma formal-swap formal-bin formal-pair formal-live formal-cmp formal-cmp-track formal-head
