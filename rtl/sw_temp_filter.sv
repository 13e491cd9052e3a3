// ============================================================================
// sw_temp_filter.sv : sensor code synchronizer and stability filter
// ============================================================================

`include "sw_assert.svh"

module sw_temp_filter
  import sw_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [TEMP_W-1:0] temp_code_i,
    output logic [TEMP_W-1:0] temp_o
);

  // --------------------------------------------------------------------------
  // Synchronizer
  // --------------------------------------------------------------------------
  // The bits are synchronized independently, so a code changing during capture
  // can come out torn for one sample. It is accepted only once two successive
  // samples agree.
  logic [TEMP_W-1:0] sync_code;

  sw_sync #(
      .WIDTH      (TEMP_W),
      .STAGES     (2),
      .RESET_VALUE('0)
  ) u_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(temp_code_i),
      .sync_o (sync_code)
  );

  // --------------------------------------------------------------------------
  // Stability filter
  // --------------------------------------------------------------------------
  logic [TEMP_W-1:0] previous_q;
  logic [TEMP_W-1:0] code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q <= '0;
      code_q     <= '0;
    end else begin
      previous_q <= sync_code;
      if (sync_code == previous_q) begin
        code_q <= sync_code;
      end
    end
  end

  assign temp_o = code_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_code_was_seen_twice, $changed(code_q) |-> $past(sync_code) == $past(previous_q))

endmodule
