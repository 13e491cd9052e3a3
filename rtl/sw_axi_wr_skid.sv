// ============================================================================
// sw_axi_wr_skid.sv : two-entry skid buffer with a ready hold
// ============================================================================

`include "sw_assert.svh"

module sw_axi_wr_skid #(
    parameter int unsigned WIDTH        = 8,
    parameter bit          READY_ON_POP = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             hold_i,
    input  logic             valid_i,
    output logic             ready_o,
    input  logic [WIDTH-1:0] data_i,
    output logic             valid_o,
    input  logic             ready_i,
    output logic [WIDTH-1:0] data_o
);

  logic             open_q;
  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             spill_valid_q;
  logic [WIDTH-1:0] spill_data_q;
  logic             push;
  logic             pop;
  logic             out_load;

  // Ready depends on the spill register and the hold, and opens in the
  // second cycle out of reset. The hold must come from registers, so that no
  // input reaches ready_o. With READY_ON_POP a full buffer also takes a beat
  // while its output entry leaves, so ready_i reaches ready_o and must come
  // from registers too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign pop      = out_valid_q && ready_i;
  assign ready_o  = open_q && !hold_i && (!spill_valid_q || (READY_ON_POP && pop));
  assign push     = valid_i && ready_o;
  assign out_load = pop || !out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      spill_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q   <= spill_valid_q || push;
        spill_valid_q <= spill_valid_q && push;
      end else if (push) begin
        spill_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= spill_valid_q ? spill_data_q : data_i;
    end
    if (push && (spill_valid_q || !out_load)) begin
      spill_data_q <= data_i;
    end
  end

  assign valid_o = out_valid_q;
  assign data_o  = out_data_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT_HANDSHAKE(a_in_hold, valid_i, ready_o, data_i)
  `SW_ASSERT_HANDSHAKE(a_out_hold, valid_o, ready_i, data_o)
  `SW_ASSERT(a_spill_only_when_full, spill_valid_q |-> out_valid_q)
  `SW_ASSERT(a_push_into_full, push && spill_valid_q |-> pop)

  // Checked through reset, so the reset term is part of the property
  `SW_ASSERT(a_ready_reset, !rst_ni |=> !ready_o, clk_i, 1'b1)

endmodule
