# Compression encoder proof without bound, and its cover task

TRACK_SBY := dv/formal/cmp_track/track.sby
TRACK_PREFIX := $(BUILD)/formal/cmp_track

.PHONY: formal-cmp-track

# Run the tasks one after the other, to keep to two solver processes
formal-cmp-track:
	@echo "formal-cmp-track: SymbiYosys on $(TRACK_SBY), k-induction proof at depth 3, then covers to depth 12"
	rm -rf $(TRACK_PREFIX)_prove $(TRACK_PREFIX)_cover
	mkdir -p $(dir $(TRACK_PREFIX))
	TMPDIR=/tmp sby -f --prefix $(TRACK_PREFIX) $(TRACK_SBY) prove \
		|| { echo "formal-cmp-track: FAIL, proof"; exit 1; }
	@grep -q '^PASS' $(TRACK_PREFIX)_prove/status || { echo "formal-cmp-track: FAIL, proof not passed"; exit 1; }
	TMPDIR=/tmp sby -f --prefix $(TRACK_PREFIX) $(TRACK_SBY) cover \
		|| { echo "formal-cmp-track: FAIL, covers"; exit 1; }
	@grep -q '^PASS' $(TRACK_PREFIX)_cover/status || { echo "formal-cmp-track: FAIL, a cover was not reached"; exit 1; }
	@echo "formal-cmp-track: PASS"
