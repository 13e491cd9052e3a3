// ============================================================================
// sw_route_unit.sv : output selection and next-hop route masks
// ============================================================================

`include "sw_assert.svh"

module sw_route_unit
  import sw_pkg::*;
#(
    parameter int unsigned NUM_VCS       = MAX_VCS,
    parameter bit          NONMINIMAL_EN = NONMINIMAL_EN_DEFAULT
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  sw_coord_t                                                node_coord_i,
    input  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               cand_keep_valid_i,
    input  sw_port_mask_t [NUM_PORTS-1:0][NUM_VCS-1:0]               cand_keep_mask_i,
    input  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               cand_pop_valid_i,
    input  sw_port_mask_t [NUM_PORTS-1:0][NUM_VCS-1:0]               cand_pop_mask_i,
    input  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               vc_popped_i,
    input  logic          [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] out_credits_i,
    input  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               out_free_i,
    output logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               sel_valid_o,
    output sw_port_e      [NUM_PORTS-1:0][NUM_VCS-1:0]               sel_port_o,
    // verilator lint_off UNUSEDSIGNAL
    // No route mask is made for the local output
    input  sw_header_t    [NUM_PORTS-1:0]                            xb_header_i,
    // verilator lint_on UNUSEDSIGNAL
    output sw_port_mask_t [NUM_PORTS-1:0]                            next_mask_o
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int unsigned CAND_KEEP = 0;
  localparam int unsigned CAND_POP = 1;
  localparam int unsigned NUM_CANDS = 2;

  // Tie order by port number: Down, East, West, North, South, Up, Local
  localparam int unsigned TIE_RANK[NUM_PORTS] = '{
      1,  // East
      2,  // West
      3,  // North
      4,  // South
      5,  // Up
      0,  // Down
      6  // Local
  };

  // --------------------------------------------------------------------------
  // Output VC state, shared by every input
  // --------------------------------------------------------------------------
  // avail[v][o]: output VC (o, v) is free and has a credit.
  // prefer[v][a][b]: output a is chosen over output b when both are eligible.
  logic [NUM_VCS-1:0][NUM_PORTS-1:0] avail;
  logic [NUM_VCS-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] prefer;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc_state
    for (genvar a = 0; a < NUM_PORTS; a++) begin : g_out
      assign avail[v][a] = out_free_i[a][v] && (out_credits_i[a][v] != '0);

      for (genvar b = 0; b < NUM_PORTS; b++) begin : g_versus
        if (a == b) begin : g_self
          assign prefer[v][a][b] = 1'b1;
        end else if (TIE_RANK[a] < TIE_RANK[b]) begin : g_ahead
          assign prefer[v][a][b] = (out_credits_i[a][v] >= out_credits_i[b][v]);
        end else begin : g_behind
          assign prefer[v][a][b] = (out_credits_i[a][v] > out_credits_i[b][v]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Selection per candidate
  // --------------------------------------------------------------------------
  logic          [NUM_CANDS-1:0][NUM_PORTS-1:0][NUM_VCS-1:0] cand_valid;
  sw_port_mask_t [NUM_CANDS-1:0][NUM_PORTS-1:0][NUM_VCS-1:0] cand_mask;

  assign cand_valid[CAND_KEEP] = cand_keep_valid_i;
  assign cand_valid[CAND_POP]  = cand_pop_valid_i;
  assign cand_mask[CAND_KEEP]  = cand_keep_mask_i;
  assign cand_mask[CAND_POP]   = cand_pop_mask_i;

  logic [NUM_CANDS-1:0][NUM_PORTS-1:0][NUM_VCS-1:0] sel_valid_d, sel_valid_q;
  sw_port_e [NUM_CANDS-1:0][NUM_PORTS-1:0][NUM_VCS-1:0] sel_port_d, sel_port_q;

  for (genvar c = 0; c < NUM_CANDS; c++) begin : g_cand
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        sw_port_mask_t eligible;
        sw_port_mask_t pick;

        assign eligible = cand_mask[c][p][v] & avail[v];

        // The winner is eligible and preferred over every other eligible port
        for (genvar a = 0; a < NUM_PORTS; a++) begin : g_pick
          assign pick[a] = eligible[a] && (&(prefer[v][a] | ~eligible));
        end

        assign sel_valid_d[c][p][v] = cand_valid[c][p][v] && (|eligible);

        always_comb begin
          logic [PORT_W-1:0] port;
          port = '0;
          for (int a = 0; a < NUM_PORTS; a++) begin
            if (pick[a]) begin
              port |= PORT_W'(a);
            end
          end
          sel_port_d[c][p][v] = sw_port_e'(port);
        end

        // Selection checks, against the raw inputs
        `SW_ASSERT(a_pick_single, sel_valid_d[c][p][v] |-> $onehot(pick))
        `SW_ASSERT(a_pick_in_mask, sel_valid_d[c][p][v] |-> cand_mask[c][p][v][sel_port_d[c][p][v]])
        `SW_ASSERT(a_pick_free, sel_valid_d[c][p][v] |-> out_free_i[sel_port_d[c][p][v]][v])
        `SW_ASSERT(a_pick_credit,
                   sel_valid_d[c][p][v] |-> (out_credits_i[sel_port_d[c][p][v]][v] != '0))
        `SW_ASSERT(a_pick_needs_cand, sel_valid_d[c][p][v] |-> cand_valid[c][p][v])

        for (genvar o = 0; o < NUM_PORTS; o++) begin : g_check_rank
          `SW_ASSERT(a_pick_made,
                     cand_valid[c][p][v] && cand_mask[c][p][v][o] && out_free_i[o][v]
                     && (out_credits_i[o][v] != '0)
                     |-> sel_valid_d[c][p][v])
          `SW_ASSERT(a_pick_best,
                     sel_valid_d[c][p][v] && cand_mask[c][p][v][o] && out_free_i[o][v]
                     && (out_credits_i[o][v] != '0)
                     |-> (out_credits_i[sel_port_d[c][p][v]][v] > out_credits_i[o][v])
                     || ((out_credits_i[sel_port_d[c][p][v]][v] == out_credits_i[o][v])
                     && (TIE_RANK[sel_port_d[c][p][v]] <= TIE_RANK[o])))
        end

        // Route function results seen as candidates
        `SW_ASSERT(a_cand_mask_nonempty, cand_valid[c][p][v] |-> (cand_mask[c][p][v] != '0))
        `SW_ASSERT(a_cand_local_alone,
                   cand_valid[c][p][v] && cand_mask[c][p][v][PORT_LOCAL]
                   |-> (cand_mask[c][p][v] == sw_port_mask_t'(1 << PORT_LOCAL)))
      end
    end
  end

  // --------------------------------------------------------------------------
  // Selection registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= '0;
      sel_port_q  <= '0;
    end else begin
      sel_valid_q <= sel_valid_d;
      sel_port_q  <= sel_port_d;
    end
  end

  // The pop of the previous cycle decides which head is now at the front
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stage2
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign sel_valid_o[p][v] = vc_popped_i[p][v] ? sel_valid_q[CAND_POP][p][v]
                                                   : sel_valid_q[CAND_KEEP][p][v];
      assign sel_port_o[p][v]  = vc_popped_i[p][v] ? sel_port_q[CAND_POP][p][v]
                                                   : sel_port_q[CAND_KEEP][p][v];
    end
  end

  `SW_ASSERT_KNOWN(a_sel_valid_known, sel_valid_o)

  // --------------------------------------------------------------------------
  // Next-hop route masks
  // --------------------------------------------------------------------------
  for (genvar o = 0; o < NUM_DIRS; o++) begin : g_next
    sw_coord_t neighbor;

    // Coordinates wrap at the mesh edge. Those outputs are tied off and never
    // selected, so the mask computed there is never used.
    always_comb begin
      neighbor = node_coord_i;
      case (sw_port_e'(o))
        PORT_EAST:  neighbor.x = node_coord_i.x + X_W'(1);
        PORT_WEST:  neighbor.x = node_coord_i.x - X_W'(1);
        PORT_NORTH: neighbor.y = node_coord_i.y + Y_W'(1);
        PORT_SOUTH: neighbor.y = node_coord_i.y - Y_W'(1);
        PORT_UP:    neighbor.z = node_coord_i.z + Z_W'(1);
        PORT_DOWN:  neighbor.z = node_coord_i.z - Z_W'(1);
        default:    neighbor = node_coord_i;
      endcase
    end

    sw_route_fn #(
        .NONMINIMAL_EN(NONMINIMAL_EN)
    ) u_route_fn (
        .cur_i   (neighbor),
        .header_i(xb_header_i[o]),
        .mask_o  (next_mask_o[o])
    );

`ifndef SYNTHESIS
    logic header_known;
    assign header_known = !$isunknown(xb_header_i[o]);
`endif

    `SW_ASSERT(a_next_local_at_dst,
               header_known && (xb_header_i[o].dst == neighbor)
               |-> (next_mask_o[o] == sw_port_mask_t'(1 << PORT_LOCAL)))
    `SW_ASSERT(a_next_mask_nonempty,
               header_known && (xb_header_i[o].dst != neighbor)
               |-> (next_mask_o[o] != '0) && !next_mask_o[o][PORT_LOCAL])
  end

  // Packets leave the router at the local output
  assign next_mask_o[PORT_LOCAL] = '0;

endmodule
