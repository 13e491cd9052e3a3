// ============================================================================
// held_check.sv : proof that a held change never equals the state
// ============================================================================

module sw_ctrl_held_check (
    input logic clk_i,
    input logic rst_ni,
    input logic is_root_i,
    input logic held_due,
    input logic held_apply
);

  logic first_cycle = 1'b1;
  logic root_q;

  // The root strap is a tie-off, so it keeps its first value
  always @(posedge clk_i) begin
    first_cycle <= 1'b0;
    root_q      <= is_root_i;
    if (first_cycle) assume (!rst_ni);
    if (!first_cycle) assume (is_root_i == root_q);
    if (rst_ni) begin
      assert (!(held_due && !held_apply));
    end
  end

endmodule

bind sw_ctrl sw_ctrl_held_check u_held_check (.*);
