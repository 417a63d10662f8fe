+incdir+dv/top
+incdir+dv/axi
-f
rtl/hl_tdc.f
-f
dv/sim_models.f
dv/bind/hl_cap_checker.sv
dv/bind/hl_crs_checker.sv
dv/bind/hl_fin_table_checker.sv
dv/bind/hl_fin_checker.sv
dv/bind/hl_fin_lookup_checker.sv
dv/bind/hl_swap_checker.sv
dv/bind/hl_lane_checker.sv
dv/bind/hl_chq_checker.sv
dv/bind/hl_ram_fifo_checker.sv
dv/bind/hl_mrg_checker.sv
dv/bind/hl_mrg_bind.sv
dv/bind/hl_dma_checker.sv
dv/bind/hl_dma_bind.sv
dv/bind/hl_cmp_internal_checker.sv
dv/bind/hl_cmp_internal_bind.sv
dv/bind/hl_cmp_checker.sv
dv/bind/hl_cmp_bind.sv
dv/bind/hl_reg_checker.sv
dv/bind/hl_reg_bind.sv
dv/bind/hl_cdt_checker.sv
dv/bind/hl_cdt_bind.sv
dv/bind/hl_ram_count_checker.sv
dv/bind/hl_ram_count_bind.sv
dv/bind/hl_unit_port_checker.sv
dv/bind/hl_hst_checker.sv
dv/bind/hl_hst_fifo_checker.sv
dv/bind/hl_hst_bin_checker.sv
dv/bind/hl_hst_pair_checker.sv
dv/bind/hl_hst_step_checker.sv
dv/bind/hl_hst_near_checker.sv
dv/bind/hl_hst_bind.sv
dv/bind/hl_msr_checker.sv
dv/bind/hl_msr_context_checker.sv
dv/bind/hl_msr_bind.sv
dv/bind/hl_wnd_checker.sv
dv/bind/hl_wnd_bind.sv
dv/top/hl_delay_line.sv
dv/top/hl_axil_host.sv
dv/axi/hl_axi_mem.sv
dv/top/tb_hl_tdc.sv
