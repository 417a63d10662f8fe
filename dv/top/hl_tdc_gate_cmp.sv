// Compression checker on the lockstep RTL

`include "hl_defs.vh"

// Bind the checker to the RTL twin's encoder from the testbench, because the
// simulator puts no bound instance below the bound lockstep module. The twin
// takes the netlist's inputs and matches its outputs in every clock.
bind tb_hl_tdc hl_cmp_checker #(
    .TIME_WIDTH(`HL_TIME_WIDTH)
) u_gate_cmp_checker (
    .clk         (u_lockstep.u_rtl.u_dma.u_cmp.clk),
    .rst_n       (u_lockstep.u_rtl.u_dma.u_cmp.rst_n),
    .clear       (u_lockstep.u_rtl.u_dma.u_cmp.clear),
    .compress    (u_lockstep.u_rtl.u_dma.u_cmp.compress),
    .release_held(u_lockstep.u_rtl.u_dma.u_cmp.release_held),
    .in_0_valid  (u_lockstep.u_rtl.u_dma.u_cmp.in_0_valid),
    .in_0_record (u_lockstep.u_rtl.u_dma.u_cmp.in_0_record),
    .in_1_valid  (u_lockstep.u_rtl.u_dma.u_cmp.in_1_valid),
    .in_1_record (u_lockstep.u_rtl.u_dma.u_cmp.in_1_record),
    .in_ready    (u_lockstep.u_rtl.u_dma.u_cmp.in_ready),
    .out_0_valid (u_lockstep.u_rtl.u_dma.u_cmp.out_0_valid),
    .out_0_record(u_lockstep.u_rtl.u_dma.u_cmp.out_0_record),
    .out_1_valid (u_lockstep.u_rtl.u_dma.u_cmp.out_1_valid),
    .out_1_record(u_lockstep.u_rtl.u_dma.u_cmp.out_1_record),
    .held_count  (u_lockstep.u_rtl.u_dma.u_cmp.held_count),
    .idle        (u_lockstep.u_rtl.u_dma.u_cmp.idle)
);
