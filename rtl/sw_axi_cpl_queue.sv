// ============================================================================
// sw_axi_cpl_queue.sv : completer issue queue with an open slot
// ============================================================================

`include "sw_assert.svh"

module sw_axi_cpl_queue #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             wr_en_i,
    input  logic [WIDTH-1:0] wr_data_i,
    input  logic             commit_i,
    input  logic             pop_i,
    output logic             valid_o,
    output logic [WIDTH-1:0] data_o
);

  // The slot at the write pointer is open: it is written while a packet is
  // received and joins the queue only at commit, so a packet is never
  // visible before its last beat.
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;

  sw_ram_2p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(wr_data_i),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(data_o)
  );

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (commit_i) begin
        wr_ptr_q <= (int'(wr_ptr_q) == DEPTH - 1) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= (int'(rd_ptr_q) == DEPTH - 1) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(commit_i) - COUNT_W'(pop_i);
    end
  end

  assign valid_o = (count_q != '0);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_open_slot_free, wr_en_i |-> (int'(count_q) < DEPTH))
  `SW_ASSERT(a_commit_room, commit_i |-> (int'(count_q) < DEPTH))
  `SW_ASSERT(a_pop_valid, pop_i |-> valid_o)
  `SW_ASSERT_KNOWN(a_controls_known, {wr_en_i, commit_i, pop_i})

endmodule
