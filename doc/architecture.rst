==========================================
Sternway-NoC Node Microarchitecture
==========================================

This document describes how the node is built: its units, the signals between
them, the router pipeline and the storage. What is seen at the node's ports
is specified in the interface datasheet, which takes precedence where the two
differ.

1. Units
========

The node is a set of modules with the prefix ``sw_``. Shared types and
constants come from ``sw_pkg``, the register map from ``sw_reg_pkg``, and every
module includes the assertion macros of ``sw_assert.svh``.

.. table:: Units

   ===================  =====  ===========================================================
   Module               Count  Function
   ===================  =====  ===========================================================
   sw_node              1      Node top, straps and external ports
   sw_router            1      Seven-port router
   sw_input_unit        7      Class buffers, VC state, wait age, credit return
   sw_class_buf         16     Ten flit slots of one class shared by its VCs (eight for one
                               VC with THERMAL_EN = 0), two per input unit and two in the NI
   sw_route_unit        1      Output selection and next-hop route masks
   sw_route_fn          7      Routing function (six in the router, one in the NI)
   sw_vc_alloc          1      VC allocator
   sw_sw_alloc          1      Switch allocator
   sw_age_arbiter       many   Age and round-robin arbiter of both allocators
   sw_output_unit       7      Outstanding counts, output VC ownership, link register
   sw_send_rule         9      Sending rule and free counts (one per output unit, two in
                               the NI)
   sw_xbar              1      7×7 crossbar
   sw_ni                1      Network interface (ingress, egress, throttle)
   sw_regulation        1      Regulation unit: temperature filter, register block, idle
                               flag register, root compare, sideband node and controller
   sw_regs              1      APB register block
   sw_ctrl              1      Regulation controller, active at the root
   sw_sideband          1      Drain AND tree, temperature maximum, state broadcast
   sw_temp_filter       1      Temperature synchronizer and stability filter
   sw_ram_2p            many   Flop-array RAM wrapper
   sw_sync              many   Synchronizer wrapper
   sw_reset_sync        1      Reset synchronizer of the mesh
   sw_mesh              1      Reference mesh of MX×MY×MZ nodes
   ===================  =====  ===========================================================

2. Router pipeline
==================

2.1 Stages
----------

A flit crosses a router in three stages. The link register of the upstream
router (or of the NI) is the only register between routers, and the wire
delay of the link falls in stage 1.

.. table:: Router stages

   =====  ===========================================================================
   Stage  Work
   =====  ===========================================================================
   1      The arriving flit is written into its class buffer. Output selection is
          computed for the head that will be at the front of each VC in the next
          cycle and registered.
   2      VC allocation and speculative switch allocation from registered state.
          Grants update VC ownership, credit counters and crossbar selects, pop the
          buffer and load the upstream credit register.
   3      The granted slot is read, crosses the crossbar and is written into the
          output link register. The route mask for the next router is computed for
          the granted output and replaces the header's mask.
   =====  ===========================================================================

2.2 Selection candidates
------------------------

Which head is at the front of a VC in the next cycle depends on whether the
current front leaves in this cycle's allocation. To keep allocation out of
the selection path, the input unit offers two candidates per VC, one for
"no flit leaves" and one for "one flit leaves", and the route unit registers a
selection for each. In stage 2 the registered pop of the previous cycle picks
one. Both candidates come from registers and the link input only.

2.3 Credit loop
---------------

A flit granted upstream in cycle g is counted as outstanding from the end of
cycle g. Its credit returns to the counter at the end of cycle g+4, and the
slot it held can be claimed again in cycle g+5. The downstream router loads
its credit register in the cycle its flit wins the switch. The slot is read
in the cycle after the grant, and the next flit for that slot arrives at least
three cycles later. Eight slots for one VC exceed the five-cycle loop, so one
VC streams at one flit per cycle.

2.4 Class buffers and the sending rule
--------------------------------------

Every receiver of a link (the seven input units and the NI egress) holds one
``sw_class_buf`` per message class. Its ten slots are shared by the class's
two epoch VCs, each of which keeps its own order as a list of slots. The
sender of the link keeps the receiver within its slots by the sending rule of
the interface datasheet (section 3.2), which one module, ``sw_send_rule``,
computes for every output unit and for the NI ingress. Each VC is guaranteed
two slots and holds at most eight, so in steady state the active VC of each
class has eight slots and a port still holds twenty. The link protocol is
unchanged (one credit per flit, returned per VC). The free count that output
selection compares is what the rule still allows, at most eight, and is held
in four bits (``CREDIT_W``).

3. Unit boundaries
==================

Arrays indexed by port use ``[NUM_PORTS-1:0]`` with port numbers of
``sw_port_e``, and arrays indexed by VC use ``[NUM_VCS-1:0]`` where
``NUM_VCS = sw_pkg::num_vcs(THERMAL_EN)``. All arrays in ports are packed.
"Registered" means driven directly from flops of the unit.

3.1 sw_input_unit
-----------------

Parameters: ``NUM_VCS``.

.. table:: sw_input_unit ports

   ======================  ===  ==============================  ============================================================
   Port                    Dir  Type                            Meaning
   ======================  ===  ==============================  ============================================================
   clk_i, rst_ni           in   logic
   flit_i                  in   sw_flit_t                       Arriving flit (stage 1)
   credit_o                out  sw_credit_t                     Registered credit for the flit granted in the previous cycle
   vc_valid_o              out  [NUM_VCS-1:0]                   Front flit present (registered)
   vc_head_o               out  [NUM_VCS-1:0]                   Front flit is a head (registered)
   vc_tail_o               out  [NUM_VCS-1:0]                   Front flit is a tail (registered)
   vc_owns_o               out  [NUM_VCS-1:0]                   Front packet owns an output VC (registered)
   vc_out_port_o           out  sw_port_e [NUM_VCS-1:0]         Port of the owned output VC (registered)
   vc_age_o                out  [NUM_VCS-1:0][AGE_W-1:0]        Cycles the front flit has waited, saturating (registered)
   vc_empty_o              out  [NUM_VCS-1:0]                   Buffer empty (registered)
   vc_popped_o             out  [NUM_VCS-1:0]                   A flit left the VC in the previous cycle (registered)
   cand_keep_valid_o       out  [NUM_VCS-1:0]                   Next front is a head if no flit leaves this cycle
   cand_keep_mask_o        out  sw_port_mask_t [NUM_VCS-1:0]    Its route mask
   cand_pop_valid_o        out  [NUM_VCS-1:0]                   Next front is a head if one flit leaves this cycle
   cand_pop_mask_o         out  sw_port_mask_t [NUM_VCS-1:0]    Its route mask
   va_grant_i              in   [NUM_VCS-1:0]                   The front head of the VC was granted an output VC
   va_port_i               in   sw_port_e [NUM_VCS-1:0]         Port of that output VC
   sa_grant_i              in   logic                           One flit of sa_grant_vc_i leaves (stage 2)
   sa_grant_vc_i           in   [VC_W-1:0]                      VC of the leaving flit
   rd_flit_o               out  sw_flit_t                       Flit read in stage 3 for the previous cycle's grant
   ======================  ===  ==============================  ============================================================

A head's ownership is set by ``va_grant_i`` and cleared when its tail leaves.
Every head keeps its own header with its buffer slot, so one VC can hold four
two-flit packets. The candidate outputs depend only on registers and
``flit_i``.

3.2 sw_route_fn
---------------

Parameters: ``NONMINIMAL_EN``. Combinational. Inputs ``cur_i`` (sw_coord_t)
and ``header_i`` (sw_header_t), output ``mask_o`` (sw_port_mask_t), the
routing function of the interface datasheet, section 4.

3.3 sw_route_unit
-----------------

Parameters: ``NUM_VCS``, ``NONMINIMAL_EN``.

.. table:: sw_route_unit ports

   ======================  ===  ==============================================  =================================================
   Port                    Dir  Type                                            Meaning
   ======================  ===  ==============================================  =================================================
   clk_i, rst_ni           in   logic
   node_coord_i            in   sw_coord_t                                      This node
   cand_keep_valid_i       in   [NUM_PORTS-1:0][NUM_VCS-1:0]                    From the input units
   cand_keep_mask_i        in   sw_port_mask_t [NUM_PORTS-1:0][NUM_VCS-1:0]
   cand_pop_valid_i        in   [NUM_PORTS-1:0][NUM_VCS-1:0]
   cand_pop_mask_i         in   sw_port_mask_t [NUM_PORTS-1:0][NUM_VCS-1:0]
   vc_popped_i             in   [NUM_PORTS-1:0][NUM_VCS-1:0]
   out_credits_i           in   [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0]      Free counts of the output VCs (registered)
   out_free_i              in   [NUM_PORTS-1:0][NUM_VCS-1:0]                    Output VC owned by no packet (registered)
   sel_valid_o             out  [NUM_PORTS-1:0][NUM_VCS-1:0]                    Stage 2 selection of input VC (p, v) is valid
   sel_port_o              out  sw_port_e [NUM_PORTS-1:0][NUM_VCS-1:0]          Selected output port
   xb_header_i             in   sw_header_t [NUM_PORTS-1:0]                     Header crossing to output o in stage 3
   next_mask_o             out  sw_port_mask_t [NUM_PORTS-1:0]                  Mask for the router beyond output o
   ======================  ===  ==============================================  =================================================

3.4 sw_vc_alloc
---------------

Parameters: ``NUM_VCS``. Output VC (o, v) may go only to input VCs numbered v.

.. table:: sw_vc_alloc ports

   ================  ===  ===========================================  ===============================================
   Port              Dir  Type                                         Meaning
   ================  ===  ===========================================  ===============================================
   clk_i, rst_ni     in   logic
   req_i             in   [NUM_PORTS-1:0][NUM_VCS-1:0]                 Head without an output VC, selection valid
   req_port_i        in   sw_port_e [NUM_PORTS-1:0][NUM_VCS-1:0]       Selected output port
   age_i             in   [NUM_PORTS-1:0][NUM_VCS-1:0][AGE_W-1:0]      Wait age
   out_free_i        in   [NUM_PORTS-1:0][NUM_VCS-1:0]                 Output VC owned by no packet
   out_credit_ok_i   in   [NUM_PORTS-1:0][NUM_VCS-1:0]                 Output VC has a credit
   grant_o           out  [NUM_PORTS-1:0][NUM_VCS-1:0]                 Input VC (p, v) gets output VC (req_port, v)
   ================  ===  ===========================================  ===============================================

3.5 sw_sw_alloc
---------------

Parameters: ``NUM_VCS``.

.. table:: sw_sw_alloc ports

   ================  ===  ===========================================  =====================================================
   Port              Dir  Type                                         Meaning
   ================  ===  ===========================================  =====================================================
   clk_i, rst_ni     in   logic
   req_i             in   [NUM_PORTS-1:0][NUM_VCS-1:0]                 Switch request of input VC (p, v)
   req_spec_i        in   [NUM_PORTS-1:0][NUM_VCS-1:0]                 Request is speculative (head without an output VC)
   req_port_i        in   sw_port_e [NUM_PORTS-1:0][NUM_VCS-1:0]       Requested output port
   age_i             in   [NUM_PORTS-1:0][NUM_VCS-1:0][AGE_W-1:0]      Wait age
   va_grant_i        in   [NUM_PORTS-1:0][NUM_VCS-1:0]                 VC allocation result of the same cycle
   in_grant_o        out  [NUM_PORTS-1:0]                              Input p sends a flit
   in_grant_vc_o     out  [NUM_PORTS-1:0][VC_W-1:0]                    From this VC
   out_grant_o       out  [NUM_PORTS-1:0]                              Output o receives a flit
   out_grant_in_o    out  sw_port_e [NUM_PORTS-1:0]                    From this input port
   out_grant_vc_o    out  [NUM_PORTS-1:0][VC_W-1:0]                    On this VC
   ================  ===  ===========================================  =====================================================

Grants are final, because a speculative grant without the matching VC grant
is dropped inside the allocator. Round-robin state moves on final grants only.
The VC and input-port outputs are meaningful only while their grant bit is
high. A non-speculative request is raised only when the owned output VC has a
credit.

3.6 sw_router
-------------

Parameters: ``NUM_VCS``, ``NONMINIMAL_EN``. Ports ``clk_i``, ``rst_ni``,
``node_coord_i``, ``flit_i``, ``credit_o``, ``flit_o``, ``credit_i`` (each
``[NUM_PORTS-1:0]`` of sw_flit_t or sw_credit_t, port 6 toward the NI) and
``idle_o`` (``[NUM_EPOCHS-1:0]``): every input VC of the set empty and no
output VC of the set with a flit outstanding. The router holds the output units
and the crossbar.

3.7 sw_ni
---------

Parameters: ``MX``, ``MY``, ``MZ``, ``THERMAL_EN``, ``NONMINIMAL_EN``.

.. table:: sw_ni ports

   =====================  ===  ====================  ===============================================================
   Port                   Dir  Type                  Meaning
   =====================  ===  ====================  ===============================================================
   clk_i, rst_ni          in   logic
   node_coord_i           in   sw_coord_t
   s_axis_*, m_axis_*          see datasheet         AXI4-Stream and per-class flow control ports of the node
   inj_flit_o             out  sw_flit_t             Registered flit toward the router's local input
   inj_credit_i           in   sw_credit_t           Credits from the router's local input
   ej_flit_i              in   sw_flit_t             Flit from the router's local output
   ej_credit_o            out  sw_credit_t           Registered credit toward the router's local output
   state_i                in   sw_state_word_t       Received state word
   temp_i                 in   [TEMP_W-1:0]          Filtered temperature code of the node
   idle_o                 out  [NUM_EPOCHS-1:0]      NI part of the idle flags
   epoch_o                out  logic                 Adopted epoch
   throttle_active_o      out  logic                 Injection is being limited
   err_runt_o             out  logic                 One-cycle pulse per runt
   err_long_o             out  logic                 One-cycle pulse per over-long packet
   err_dest_o             out  logic                 One-cycle pulse per bad destination
   =====================  ===  ====================  ===============================================================

3.8 sw_regulation, sw_sideband, sw_temp_filter, sw_ctrl and sw_regs
--------------------------------------------------------------------

``sw_regulation`` takes the node's parameters and holds the four modules
below, with the register that samples the node's idle flags and the compare
of the straps with the root. It passes the sideband links, the APB port, the
sensor input and the interrupt of the node, takes the router's and the NI's
idle flags, the NI's adopted epoch, throttle state and error pulses, and
returns the received state word, the filtered temperature code and the
controller's word (``ctrl_state``, read by the testbench). With THERMAL_EN = 0
it holds only the filter and the register block. The layout treats it as the
unit 'regulation'.

.. table:: Thermal unit ports

   ==============  ====================  =======  ===========================  =======================================
   Module          Port                  Dir      Type                         Meaning
   ==============  ====================  =======  ===========================  =======================================
   sw_temp_filter  temp_code_i           in       [TEMP_W-1:0]                 Asynchronous sensor code
   sw_temp_filter  temp_o                out      [TEMP_W-1:0]                 Filtered code (registered)
   sw_sideband     node_coord_i          in       sw_coord_t
   sw_sideband     sb_i, sb_o            in, out  sw_sb_link_t [NUM_DIRS-1:0]  Sideband links (sb_o registered)
   sw_sideband     idle_i                in       [NUM_EPOCHS-1:0]             Node idle flags (registered in sw_node)
   sw_sideband     temp_i                in       [TEMP_W-1:0]                 Node code
   sw_sideband     ctrl_state_i          in       sw_state_word_t              Controller word (root)
   sw_sideband     state_o               out      sw_state_word_t              Received word (registered)
   sw_sideband     root_idle_o           out      [NUM_EPOCHS-1:0]             Reduced idle flags (root, registered)
   sw_sideband     root_temp_o           out      [TEMP_W-1:0]                 Reduced maximum (root, registered)
   sw_ctrl         is_root_i             in       logic                        Straps are (0,0,0)
   sw_ctrl         cfg_i                 in       sw_ctrl_cfg_t                From the register block
   sw_ctrl         root_idle_i           in       [NUM_EPOCHS-1:0]
   sw_ctrl         root_temp_i           in       [TEMP_W-1:0]
   sw_ctrl         state_o               out      sw_state_word_t              Controller word (registered)
   sw_ctrl         status_o              out      sw_ctrl_status_t
   sw_ctrl         drain_stall_o         out      logic                        One-cycle pulse
   sw_regs         APB ports                                                   See the interface datasheet
   sw_regs         state_i               in       sw_state_word_t              Received word
   sw_regs         ni_epoch_i            in       logic                        Adopted epoch of the NI
   sw_regs         ni_throttle_active_i  in       logic                        NI injection is limited
   sw_regs         temp_i                in       [TEMP_W-1:0]                 Filtered code
   sw_regs         ni_err_runt_i         in       logic                        Runt pulse
   sw_regs         ni_err_long_i         in       logic                        Over-long pulse
   sw_regs         ni_err_dest_i         in       logic                        Bad-destination pulse
   sw_regs         cfg_o                 out      sw_ctrl_cfg_t                Controller configuration
   sw_regs         ctrl_status_i         in       sw_ctrl_status_t             Zero with THERMAL_EN = 0
   sw_regs         ctrl_drain_stall_i    in       logic                        Zero with THERMAL_EN = 0
   sw_regs         irq_o                 out      logic                        Level interrupt (registered)
   ==============  ====================  =======  ===========================  =======================================

All four take ``clk_i`` and ``rst_ni``, and sw_sideband, sw_ctrl and sw_regs
take ``MX``, ``MY`` and ``MZ``. sw_regs also takes ``node_coord_i``,
``THERMAL_EN`` and ``NONMINIMAL_EN``.

4. Unit datasheets
==================

Each unit has a datasheet of its own in the ``doc/units`` folder, which gives
its internal structure, registers, timing and assertions. They are listed
below.

.. table:: Unit datasheets

   ============================================  =====================================
   Datasheet                                     Units
   ============================================  =====================================
   Input Unit                                    sw_input_unit, sw_class_buf
   Route Unit                                    sw_route_fn, sw_route_unit
   Allocators                                    sw_age_arbiter, sw_vc_alloc,
                                                 sw_sw_alloc
   Router Top, Output Unit, Crossbar and Fabric  sw_router, sw_output_unit,
                                                 sw_send_rule, sw_xbar, sw_node,
                                                 sw_regulation, sw_mesh
   Network Interface                             sw_ni and its parts
   Register Block and Regulation Controller      sw_regs, sw_ctrl
   Sideband Node                                 sw_sideband, sw_temp_filter
   Unit Testbenches                              Tests of the route unit, allocators
                                                 and sideband node
   ============================================  =====================================
