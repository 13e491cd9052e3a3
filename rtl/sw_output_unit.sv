// ============================================================================
// sw_output_unit.sv : output credits, VC ownership and link register
// ============================================================================

`include "sw_assert.svh"

module sw_output_unit
  import sw_pkg::*;
#(
    parameter int unsigned NUM_VCS = MAX_VCS
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic          [NUM_VCS-1:0]               va_grant_i,
    input  logic                                      sa_grant_i,
    input  sw_port_mask_t                             sa_in_onehot_i,
    input  logic          [   VC_W-1:0]               sa_vc_i,
    input  logic                                      sa_tail_i,
    input  sw_credit_t                                credit_i,
    output sw_port_mask_t                             xb_sel_o,
    // The crossed valid and VC are only compared with the registered grant.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sw_flit_t                                  xb_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output sw_flit_t                                  flit_o,
    output logic          [NUM_VCS-1:0]               free_o,
    output logic          [NUM_VCS-1:0]               credit_ok_o,
    output logic          [NUM_VCS-1:0]               vc_idle_o,
    output logic          [NUM_VCS-1:0][CREDIT_W-1:0] free_count_o
);

  // --------------------------------------------------------------------------
  // Outstanding flits and the sending rule
  // --------------------------------------------------------------------------
  // The rule is applied to the next counts, so the free counts and send
  // permissions that stage 2 and selection read are registers. Returned
  // credits are taken off first, and the late switch grant only selects
  // among outcomes the rule has prepared.
  logic [NUM_VCS-1:0][CREDIT_W-1:0] outstanding_d;
  logic [NUM_VCS-1:0][CREDIT_W-1:0] outstanding_q;
  logic [NUM_VCS-1:0][CREDIT_W-1:0] returned;
  logic [NUM_VCS-1:0][CREDIT_W-1:0] free_count_d;
  logic [NUM_VCS-1:0][CREDIT_W-1:0] free_count_q;
  logic [NUM_VCS-1:0]               credit_ok_d;
  logic [NUM_VCS-1:0]               credit_ok_q;
  logic [NUM_VCS-1:0]               vc_idle_q;
  logic [NUM_VCS-1:0]               spend;
  logic [NUM_VCS-1:0]               refund;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      spend[v]         = sa_grant_i && (sa_vc_i == VC_W'(v));
      refund[v]        = credit_i.valid && (credit_i.vc == VC_W'(v));
      returned[v]      = outstanding_q[v] - CREDIT_W'(refund[v]);
      outstanding_d[v] = returned[v] + CREDIT_W'(spend[v]);
    end
  end

  sw_send_rule #(
      .NUM_VCS(NUM_VCS)
  ) u_send_rule (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .outstanding_i(returned),
      .spend_i      (spend),
      .free_o       (free_count_d),
      .ok_o         (credit_ok_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      free_count_q  <= {NUM_VCS{CREDIT_W'(VC_DEPTH)}};
      credit_ok_q   <= '1;
      vc_idle_q     <= '1;
    end else begin
      outstanding_q <= outstanding_d;
      free_count_q  <= free_count_d;
      credit_ok_q   <= credit_ok_d;
      for (int v = 0; v < NUM_VCS; v++) begin
        vc_idle_q[v] <= (outstanding_d[v] == '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output VC ownership
  // --------------------------------------------------------------------------
  // An owner's tail that wins the switch frees the VC at the end of that
  // cycle, so the VC can be granted again in the next one.
  logic [NUM_VCS-1:0] owned_d;
  logic [NUM_VCS-1:0] owned_q;
  logic [NUM_VCS-1:0] release_vc;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      release_vc[v] = spend[v] && sa_tail_i;
      owned_d[v]    = (owned_q[v] || va_grant_i[v]) && !release_vc[v];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      owned_q <= owned_d;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3 crossbar select
  // --------------------------------------------------------------------------
  logic                     xb_valid_q;
  sw_port_mask_t            xb_sel_q;
  logic          [VC_W-1:0] xb_vc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xb_valid_q <= 1'b0;
      xb_sel_q   <= '0;
      xb_vc_q    <= '0;
    end else begin
      xb_valid_q <= sa_grant_i;
      xb_sel_q   <= sa_grant_i ? sa_in_onehot_i : '0;
      xb_vc_q    <= sa_vc_i;
    end
  end

  // --------------------------------------------------------------------------
  // Link register
  // --------------------------------------------------------------------------
  // Control fields are reset. The payload is loaded only with a flit and is
  // never read while valid is low.
  logic                         link_valid_q;
  logic       [       VC_W-1:0] link_vc_q;
  logic                         link_head_q;
  logic                         link_tail_q;
  sw_header_t                   link_header_q;
  logic       [FLIT_DATA_W-1:0] link_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q  <= 1'b0;
      link_vc_q     <= '0;
      link_head_q   <= 1'b0;
      link_tail_q   <= 1'b0;
      link_header_q <= '0;
    end else begin
      link_valid_q <= xb_valid_q;
      if (xb_valid_q) begin
        link_vc_q     <= xb_vc_q;
        link_head_q   <= xb_flit_i.head;
        link_tail_q   <= xb_flit_i.tail;
        link_header_q <= xb_flit_i.header;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (xb_valid_q) begin
      link_data_q <= xb_flit_i.data;
    end
  end

  always_comb begin
    flit_o        = '0;
    flit_o.valid  = link_valid_q;
    flit_o.vc     = link_vc_q;
    flit_o.head   = link_head_q;
    flit_o.tail   = link_tail_q;
    flit_o.header = link_header_q;
    flit_o.data   = link_data_q;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign xb_sel_o     = xb_sel_q;
  assign free_o       = ~owned_q;
  assign credit_ok_o  = credit_ok_q;
  assign vc_idle_o    = vc_idle_q;
  assign free_count_o = free_count_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_check
    `SW_ASSERT(a_outstanding_depth, int'(outstanding_q[v]) <= VC_DEPTH)
    `SW_ASSERT(a_spend_allowed, spend[v] |-> credit_ok_q[v])
    `SW_ASSERT(a_refund_outstanding, refund[v] && !spend[v] |-> outstanding_q[v] != '0)
    `SW_ASSERT(a_idle_match, vc_idle_q[v] == (outstanding_q[v] == '0))
    `SW_ASSERT(a_grant_free_vc, va_grant_i[v] |-> !owned_q[v])
    `SW_ASSERT(a_spend_owned_vc, spend[v] |-> owned_q[v] || va_grant_i[v])
    `SW_ASSERT(a_release_owned_vc, release_vc[v] |-> owned_q[v])
    `SW_ASSERT(a_outstanding_covers_in_flight,
               int'(outstanding_q[v]) >= int'(xb_valid_q && (xb_vc_q == VC_W'(v)))
               + int'(link_valid_q && (link_vc_q == VC_W'(v))))
  end

  `SW_ASSERT(a_vc_in_range, sa_grant_i |-> int'(sa_vc_i) < NUM_VCS)
  `SW_ASSERT(a_select_onehot, sa_grant_i |-> $onehot(sa_in_onehot_i))
  `SW_ASSERT(a_credit_vc_in_range, credit_i.valid |-> int'(credit_i.vc) < NUM_VCS)
  `SW_ASSERT(a_stage3_select_onehot, xb_valid_q |-> $onehot(xb_sel_q))
  `SW_ASSERT(a_crossed_valid_match, xb_flit_i.valid == xb_valid_q)
  `SW_ASSERT(a_crossed_vc_match, xb_valid_q |-> xb_flit_i.vc == xb_vc_q)
  `SW_ASSERT_KNOWN(a_link_valid_known, flit_o.valid)

endmodule
