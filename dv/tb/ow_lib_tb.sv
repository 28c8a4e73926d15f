// ============================================================================
// ow_lib_tb.sv : flat-port wrapper around the library modules for cocotb
// ============================================================================

module ow_lib_tb (
    input logic clk,
    input logic rst_n,

    // Elastic buffer
    input  logic        eb_in_valid,
    output logic        eb_in_ready,
    input  logic [15:0] eb_in_data,
    output logic        eb_out_valid,
    input  logic        eb_out_ready,
    output logic [15:0] eb_out_data,

    // FIFO, depth not a power of two
    input  logic        fifo_in_valid,
    output logic        fifo_in_ready,
    input  logic [15:0] fifo_in_data,
    output logic        fifo_out_valid,
    input  logic        fifo_out_ready,
    output logic [15:0] fifo_out_data,
    output logic [ 2:0] fifo_count,

    // FIFO, one slot
    input  logic        fifo1_in_valid,
    output logic        fifo1_in_ready,
    input  logic [15:0] fifo1_in_data,
    output logic        fifo1_out_valid,
    input  logic        fifo1_out_ready,
    output logic [15:0] fifo1_out_data,
    output logic [ 0:0] fifo1_count,

    // Fork and join
    input  logic       fork_in_valid,
    output logic       fork_in_ready,
    output logic [2:0] fork_out_valid,
    input  logic [2:0] fork_out_ready,
    input  logic [2:0] join_in_valid,
    output logic [2:0] join_in_ready,
    output logic       join_out_valid,
    input  logic       join_out_ready,

    // 1R1W RAMs: one macro, eight macros, 2x2 macros, flops
    input  logic        ram128_wr_en,
    input  logic [ 6:0] ram128_wr_addr,
    input  logic [63:0] ram128_wr_data,
    input  logic        ram128_rd_en,
    input  logic [ 6:0] ram128_rd_addr,
    output logic [63:0] ram128_rd_data,
    input  logic        ram1024_wr_en,
    input  logic [ 9:0] ram1024_wr_addr,
    input  logic [63:0] ram1024_wr_data,
    input  logic        ram1024_rd_en,
    input  logic [ 9:0] ram1024_rd_addr,
    output logic [63:0] ram1024_rd_data,
    input  logic        ramwide_wr_en,
    input  logic [ 7:0] ramwide_wr_addr,
    input  logic [99:0] ramwide_wr_data,
    input  logic        ramwide_rd_en,
    input  logic [ 7:0] ramwide_rd_addr,
    output logic [99:0] ramwide_rd_data,
    input  logic        ramflop_wr_en,
    input  logic [ 4:0] ramflop_wr_addr,
    input  logic [15:0] ramflop_wr_data,
    input  logic        ramflop_rd_en,
    input  logic [ 4:0] ramflop_rd_addr,
    output logic [15:0] ramflop_rd_data,

    // Single-port RAMs: macro and flops
    input  logic         sp256_en,
    input  logic         sp256_we,
    input  logic [  7:0] sp256_addr,
    input  logic [255:0] sp256_wdata,
    output logic [255:0] sp256_rdata,
    input  logic         spflop_en,
    input  logic         spflop_we,
    input  logic [  3:0] spflop_addr,
    input  logic [ 31:0] spflop_wdata,
    output logic [ 31:0] spflop_rdata
);

  // ==========================================================================
  // Handshake modules
  // ==========================================================================
  ow_eb #(
      .WIDTH(16)
  ) u_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eb_in_valid),
      .in_ready (eb_in_ready),
      .in_data  (eb_in_data),
      .out_valid(eb_out_valid),
      .out_ready(eb_out_ready),
      .out_data (eb_out_data)
  );

  ow_fifo #(
      .WIDTH(16),
      .DEPTH(5)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  ow_fifo #(
      .WIDTH(16),
      .DEPTH(1)
  ) u_fifo1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo1_in_valid),
      .in_ready (fifo1_in_ready),
      .in_data  (fifo1_in_data),
      .out_valid(fifo1_out_valid),
      .out_ready(fifo1_out_ready),
      .out_data (fifo1_out_data),
      .count    (fifo1_count)
  );

  ow_fork #(
      .BRANCHES(3)
  ) u_fork (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fork_in_valid),
      .in_ready (fork_in_ready),
      .out_valid(fork_out_valid),
      .out_ready(fork_out_ready)
  );

  ow_join #(
      .INPUTS(3)
  ) u_join (
      .in_valid (join_in_valid),
      .in_ready (join_in_ready),
      .out_valid(join_out_valid),
      .out_ready(join_out_ready)
  );

  // ==========================================================================
  // RAM wrappers
  // ==========================================================================
  ow_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_ram128 (
      .clk    (clk),
      .wr_en  (ram128_wr_en),
      .wr_addr(ram128_wr_addr),
      .wr_data(ram128_wr_data),
      .rd_en  (ram128_rd_en),
      .rd_addr(ram128_rd_addr),
      .rd_data(ram128_rd_data)
  );

  ow_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(1024)
  ) u_ram1024 (
      .clk    (clk),
      .wr_en  (ram1024_wr_en),
      .wr_addr(ram1024_wr_addr),
      .wr_data(ram1024_wr_data),
      .rd_en  (ram1024_rd_en),
      .rd_addr(ram1024_rd_addr),
      .rd_data(ram1024_rd_data)
  );

  ow_ram_1r1w #(
      .WIDTH(100),
      .DEPTH(256)
  ) u_ramwide (
      .clk    (clk),
      .wr_en  (ramwide_wr_en),
      .wr_addr(ramwide_wr_addr),
      .wr_data(ramwide_wr_data),
      .rd_en  (ramwide_rd_en),
      .rd_addr(ramwide_rd_addr),
      .rd_data(ramwide_rd_data)
  );

  ow_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(32)
  ) u_ramflop (
      .clk    (clk),
      .wr_en  (ramflop_wr_en),
      .wr_addr(ramflop_wr_addr),
      .wr_data(ramflop_wr_data),
      .rd_en  (ramflop_rd_en),
      .rd_addr(ramflop_rd_addr),
      .rd_data(ramflop_rd_data)
  );

  ow_ram_sp #(
      .WIDTH(256),
      .DEPTH(256)
  ) u_sp256 (
      .clk  (clk),
      .en   (sp256_en),
      .we   (sp256_we),
      .addr (sp256_addr),
      .wdata(sp256_wdata),
      .rdata(sp256_rdata)
  );

  ow_ram_sp #(
      .WIDTH(32),
      .DEPTH(16)
  ) u_spflop (
      .clk  (clk),
      .en   (spflop_en),
      .we   (spflop_we),
      .addr (spflop_addr),
      .wdata(spflop_wdata),
      .rdata(spflop_rdata)
  );

endmodule
