# Proofs

.PHONY: formal

formal: formal-coarse formal-merge formal-dma
