// ============================================================================
// sw_xbar.sv : 7x7 stage 3 crossbar
// ============================================================================

`include "sw_assert.svh"

module sw_xbar
  import sw_pkg::*;
(
    // Clock and reset only serve the assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          clk_i,
    input  logic                          rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sw_flit_t      [NUM_PORTS-1:0] rd_flit_i,
    input  sw_port_mask_t [NUM_PORTS-1:0] xb_sel_i,
    output sw_header_t    [NUM_PORTS-1:0] xb_header_o,
    input  sw_port_mask_t [NUM_PORTS-1:0] next_mask_i,
    output sw_flit_t      [NUM_PORTS-1:0] xb_flit_o
);

  // --------------------------------------------------------------------------
  // AND-OR multiplexers
  // --------------------------------------------------------------------------
  sw_flit_t [NUM_PORTS-1:0] crossed;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      crossed[o] = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        crossed[o] = crossed[o] | (rd_flit_i[i] & {FLIT_W{xb_sel_i[o][i]}});
      end
    end
  end

  // --------------------------------------------------------------------------
  // Next-hop route mask
  // --------------------------------------------------------------------------
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      xb_header_o[o] = crossed[o].header;
      xb_flit_o[o]   = crossed[o];
      if (crossed[o].head) begin
        xb_flit_o[o].header.route_mask = next_mask_i[o];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_check
    `SW_ASSERT(a_select_onehot, $onehot0(xb_sel_i[o]))
    `SW_ASSERT(a_read_flit_valid, xb_sel_i[o] != '0 |-> crossed[o].valid)
    if (o != PORT_LOCAL) begin : g_link
      `SW_ASSERT(a_next_mask_nonempty, crossed[o].valid && crossed[o].head |-> next_mask_i[o] != '0)
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input_check
    logic [NUM_PORTS-1:0] users;
    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_user
      assign users[o] = xb_sel_i[o][i];
    end
    `SW_ASSERT(a_input_one_output, $onehot0(users))
  end
`endif

endmodule
