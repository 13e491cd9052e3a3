// ============================================================================
// sw_axi_rf.sv : data buffer on 1R1W register-file macros
// ============================================================================

`include "sw_assert.svh"

module sw_axi_rf #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // --------------------------------------------------------------------------
  // Tiling
  // --------------------------------------------------------------------------
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = WIDTH / MACRO_WIDTH;
  localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [MACRO_ADDR_W-1:0] wr_word;
  logic [MACRO_ADDR_W-1:0] rd_word;
  logic [       ROW_W-1:0] wr_row;
  logic [       ROW_W-1:0] rd_row;
  logic [       ROW_W-1:0] rd_row_q;
  logic [       WIDTH-1:0] row_data [ROWS];

  assign wr_word = wr_addr_i[MACRO_ADDR_W-1:0];
  assign rd_word = rd_addr_i[MACRO_ADDR_W-1:0];

  if (ROWS > 1) begin : g_rows
    assign wr_row = wr_addr_i[ADDR_W-1:MACRO_ADDR_W];
    assign rd_row = rd_addr_i[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    assign wr_row = '0;
    assign rd_row = '0;
  end

  // --------------------------------------------------------------------------
  // Macros
  // --------------------------------------------------------------------------
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_wr_en;
    logic row_rd_en;

    assign row_wr_en = wr_en_i && (wr_row == ROW_W'(row));
    assign row_rd_en = rd_en_i && (rd_row == ROW_W'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .raddr_in (rd_word),
          .ren_in   (row_rd_en),
          .rdata_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
          .waddr_in (wr_word),
          .wen_in   (row_wr_en),
          .wdata_in (wr_data_i[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end
  end

  // --------------------------------------------------------------------------
  // Read row select
  // --------------------------------------------------------------------------
  // The macros hold their output between reads, so the row of the last read
  // selects the output until the next one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_row_q <= '0;
    end else if (rd_en_i) begin
      rd_row_q <= rd_row;
    end
  end

  if (ROWS > 1) begin : g_row_select
    assign rd_data_o = row_data[rd_row_q];
  end else begin : g_single_row
    logic unused_row;
    assign unused_row = ^rd_row_q;
    assign rd_data_o  = row_data[0];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_width_tiles, WIDTH % MACRO_WIDTH == 0)
  `SW_ASSERT(a_depth_tiles, DEPTH % MACRO_DEPTH == 0)
  `SW_ASSERT(a_rows_power_of_two, (1 << ROW_W) == ROWS || ROWS == 1)
  `SW_ASSERT(a_wr_addr_known, wr_en_i |-> !$isunknown(wr_addr_i))
  `SW_ASSERT(a_rd_addr_known, rd_en_i |-> !$isunknown(rd_addr_i))
  `SW_ASSERT_KNOWN(a_enables_known, {wr_en_i, rd_en_i})

endmodule
