# Mutant draw and runs

MUTANT_MACROS := dv/models/fakeram7_256x256.v,dv/models/fakeram7_64x256.v,dv/models/fakeram7_128x64.v,dv/models/fakeram7_256x32.v,dv/models/fakeram7_2048x39.v
MUTANT_RAM := rtl/hl_ram_1r1w.v,rtl/hl_ram_1p.v,rtl/hl_ram_fifo.v,rtl/hl_ram_count.v,$(MUTANT_MACROS)

# unit:catching test:top:files drawn from:other files of the build
MUTANT_UNITS := \
	ram:test-ram-sim:hl_ram_1p:rtl/hl_ram_1p.v:$(MUTANT_MACROS) \
	cap:test-cap-sim:hl_cap:rtl/hl_cap.v,rtl/hl_cap_line.v,rtl/hl_priority_encoder.v: \
	crs:test-fin-sim:hl_crs:rtl/hl_crs.v,rtl/hl_crs_counter.v: \
	fin:test-fin-sim:hl_fin:rtl/hl_fin.v,rtl/hl_fin_linear.v,rtl/hl_fin_table.v,rtl/hl_fin_time.v:$(MUTANT_RAM) \
	chq:test-chq-sim:hl_chq:rtl/hl_chq.v,rtl/hl_chq_queue.v,rtl/hl_chq_count_fifo.v,rtl/hl_chq_counter.v:$(MUTANT_RAM) \
	mrg:test-mrg-sim:hl_mrg:rtl/hl_mrg.v,rtl/hl_mrg_node.v: \
	cmp:test-cmp-sim:hl_cmp:rtl/hl_cmp.v,rtl/hl_cmp_step.v: \
	dma:test-dma-sim:hl_dma:rtl/hl_dma.v,rtl/hl_dma_data.v,rtl/hl_dma_irq.v,rtl/hl_dma_buffer.v,rtl/hl_dma_response.v:rtl/hl_cmp_step.v,rtl/hl_cmp.v,$(MUTANT_RAM) \
	reg:test-reg-sim:hl_reg:rtl/hl_reg.v,rtl/hl_reg_write.v,rtl/hl_reg_global.v,rtl/hl_reg_table.v,rtl/hl_reg_irq.v,rtl/hl_reg_read.v,rtl/hl_reg_channel.v,rtl/hl_reg_unit.v,rtl/hl_reg_reset.v: \
	lane:test-lane-sim:hl_lane:rtl/hl_lane.v:$(MUTANT_RAM) \
	cdt:test-cdt-sim:hl_cdt:rtl/hl_cdt_histogram.v,rtl/hl_cdt_count.v,rtl/hl_cdt_build.v,rtl/hl_cdt_offset.v,rtl/hl_cdt_settings.v,rtl/hl_cdt_control.v,rtl/hl_cdt.v:$(MUTANT_RAM) \
	hst:test-hst-sim:hl_hst:rtl/hl_hst_fifo.v,rtl/hl_hst_counter.v,rtl/hl_hst_intake.v,rtl/hl_hst_pair.v,rtl/hl_hst_rmw.v,rtl/hl_hst_bin.v,rtl/hl_hst_bank.v,rtl/hl_hst_step.v,rtl/hl_hst_coinc.v,rtl/hl_hst_regs.v,rtl/hl_hst.v:$(MUTANT_RAM) \
	msr:test-msr-bus-sim:hl_msr:rtl/hl_msr_square.v,rtl/hl_msr_acc.v,rtl/hl_msr_buffer.v,rtl/hl_msr_order.v,rtl/hl_msr_mode.v,rtl/hl_msr_context.v,rtl/hl_msr_regs.v,rtl/hl_msr.v:$(MUTANT_RAM) \
	wnd:test-wnd-sim:hl_wnd:rtl/hl_wnd_sampler.v,rtl/hl_wnd_ring.v,rtl/hl_wnd_deque.v,rtl/hl_wnd_tdev.v,rtl/hl_wnd_engine.v,rtl/hl_wnd_regs.v,rtl/hl_wnd.v:$(MUTANT_RAM)

MUTANT_SEED ?= handloom

# Units a draw takes its lines from, all of them unless named
MUTANT_DRAW_UNITS ?= $(foreach unit,$(MUTANT_UNITS),$(firstword $(subst :, ,$(unit))))
MUTANT_DRAWN := $(foreach unit,$(MUTANT_UNITS),$(if $(filter $(firstword $(subst :, ,$(unit))),$(MUTANT_DRAW_UNITS)),$(unit)))

.PHONY: mutants mutants-draw mutant-prove

# Draw once; a later draw only adds rows, with MUTANT_FIRST past the last id,
# a new MUTANT_SEED and, if it is restricted, MUTANT_DRAW_UNITS
mutants-draw:
	python3 dv/mutants/draw.py --count $(or $(MUTANT_COUNT),30) --seed $(MUTANT_SEED) \
		$(if $(MUTANT_CONTROL),--control $(MUTANT_CONTROL)) \
		--first-id $(or $(MUTANT_FIRST),1) --table dv/mutants/mutants.tsv \
		$(foreach unit,$(MUTANT_DRAWN),--unit "$(unit)")

# MUTANT_JOBS sets how many mutants run at once, half the cores unless given.
# MUTANT_RUN_UNITS (unit names) or MUTANT_ONLY (row ids) run part of the table.
mutants:
	python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --units dv/mutants/units.txt \
		$(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS)) \
		$(if $(MUTANT_RUN_UNITS),--unit $(MUTANT_RUN_UNITS)) $(if $(MUTANT_ONLY),--only $(MUTANT_ONLY))

# Prove one row equivalent to the design, in the module MUTANT_TOP (the row's unit
# unless given) built from MUTANT_FILES (the row's files unless given)
mutant-prove:
	python3 dv/mutants/prove.py --table dv/mutants/mutants.tsv --id $(MUTANT) \
		$(if $(MUTANT_TOP),--top $(MUTANT_TOP)) $(if $(MUTANT_FILES),--files $(MUTANT_FILES))
