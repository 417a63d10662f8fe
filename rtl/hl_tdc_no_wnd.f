+incdir+rtl/include
rtl/hl_ram_1r1w.v
rtl/hl_ram_1p.v
rtl/hl_ram_fifo.v
rtl/hl_ram_count.v
rtl/hl_priority_encoder.v
rtl/hl_cap_line.v
rtl/hl_cap.v
rtl/hl_crs_counter.v
rtl/hl_crs.v
rtl/hl_fin_linear.v
rtl/hl_fin_table.v
rtl/hl_fin_time.v
rtl/hl_fin.v
rtl/hl_chq_counter.v
rtl/hl_chq_count_fifo.v
rtl/hl_chq_queue.v
rtl/hl_chq.v
rtl/hl_channel.v
rtl/hl_mrg_node.v
rtl/hl_mrg.v
rtl/hl_dma_data.v
rtl/hl_dma_irq.v
rtl/hl_dma_buffer.v
rtl/hl_dma_response.v
rtl/hl_cmp_step.v
rtl/hl_cmp.v
rtl/hl_dma.v
rtl/hl_reg_channel.v
rtl/hl_reg_read.v
rtl/hl_reg_reset.v
rtl/hl_reg_unit.v
rtl/hl_reg_write.v
rtl/hl_reg_global.v
rtl/hl_reg_table.v
rtl/hl_reg_irq.v
rtl/hl_reg.v
-f rtl/hl_cdt.f
-f rtl/hl_lane.f
-f rtl/hl_msr.f
-f rtl/hl_hst.f
rtl/hl_tdc.v
