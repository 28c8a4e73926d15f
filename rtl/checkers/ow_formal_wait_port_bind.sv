// ============================================================================
// ow_formal_wait_port_bind.sv : binds the port wait bound checker
// ============================================================================

bind ow_share ow_formal_wait_port u_formal_wait_port (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_arvalid ({cpu.arvalid, tm.arvalid}),
    .port_arready ({cpu.arready, tm.arready}),
    .port_arlen   ({cpu.arlen, tm.arlen}),
    .port_arburst ({cpu.arburst, tm.arburst}),
    .port_arlock  ({cpu.arlock, tm.arlock}),
    .port_awvalid ({cpu.awvalid, tm.awvalid}),
    .port_awready ({cpu.awready, tm.awready}),
    .port_awlen   ({cpu.awlen, tm.awlen}),
    .port_awburst ({cpu.awburst, tm.awburst}),
    .port_awlock  ({cpu.awlock, tm.awlock}),
    .port_wvalid  ({cpu.wvalid, tm.wvalid}),
    .port_wready  ({cpu.wready, tm.wready}),
    .ar_head_valid(ar_valid),
    .aw_head_valid(aw_present),
    .ar_grant     (ar_grant),
    .ar_grant_len ({ar_head[PORT_CPU].len, ar_head[PORT_TM].len}),
    .aw_grant     (aw_grant),
    .aw_grant_len ({aw_head[PORT_CPU].len, aw_head[PORT_TM].len}),
    .ar_refuse    (ar_refuse),
    .aw_refuse    (aw_refuse),
    .ar_seq_room  (ar_seq_room),
    .aw_seq_room  (aw_seq_room),
    .r_local_room (r_local_room),
    .b_local_room (b_local_room),
    .ddr_arready  (ddr.arready),
    .ddr_awready  (ddr.awready),
    .worder_room  (worder_room)
);
