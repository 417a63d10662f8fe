# Proofs that splitting a unit into files, or restructuring its logic, changed no logic

SPLIT_WORK := $(BUILD)/formal/split

.PHONY: formal-split formal-split-reg formal-split-cdt formal-split-dma formal-split-pair

formal-split: formal-split-reg formal-split-cdt formal-split-dma formal-split-pair

# Register block: before and after the split into write, global, table and interrupt files
formal-split-reg:
	dv/formal/split/equiv_split.sh hl_reg 07214e5 3f7840a $(SPLIT_WORK)/hl_reg \
		default CHANNELS=2 CHANNELS=2,HAS_HST=0,HAS_WND=0

# Calibration unit: before and after the split into control and settings files
formal-split-cdt:
	dv/formal/split/equiv_split.sh hl_cdt a850446 70f1a19 $(SPLIT_WORK)/hl_cdt default

# Stream writer: before and after the split into buffer and response files. The
# RAM models are elaborated, because the RAM pins take new names inside the buffer.
formal-split-dma:
	RAM=model dv/formal/split/equiv_split.sh hl_dma ae96537 a9066a8 $(SPLIT_WORK)/hl_dma default

# Bank pairing: before and after the stops of a retiring clock got a round
# robin of their own, with the event buffer of the same commit on each side
formal-split-pair:
	WITH=rtl/hl_hst_fifo.v dv/formal/split/equiv_split.sh hl_hst_pair f920d97 1486c90 $(SPLIT_WORK)/hl_hst_pair default
