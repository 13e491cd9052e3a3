// ============================================================================
// sw_ram_2p.sv : flop-array RAM wrapper, one write and one read port
// ============================================================================

`include "sw_assert.svh"

module sw_ram_2p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 8,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // Data storage is not reset: every entry is written before it is read
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  assign rd_data_o = mem_q[rd_addr_i];

  // The reset only serves the assertions
  logic unused_reset;
  assign unused_reset = rst_ni;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_wr_addr_range, wr_en_i |-> (int'(wr_addr_i) < DEPTH))
  `SW_ASSERT(a_rd_addr_range, int'(rd_addr_i) < DEPTH)
  `SW_ASSERT(a_array_size, WIDTH * DEPTH <= 4096)

endmodule
