=============================================
Router Top, Output Unit, Crossbar and Fabric
=============================================

The router (``sw_router``) connects seven input units, the route unit, the VC
allocator, the switch allocator, seven output units and the crossbar. Port 6
of every array faces the network interface. The node top (``sw_node``) adds
the NI and the regulation unit (``sw_regulation``). The regulation unit holds
the temperature filter, the register block and, in a THERMAL_EN = 1 build,
the idle flag register, the root compare, the sideband node and the
regulation controller, and it is laid out as one unit. The reference mesh
(``sw_mesh``) builds an MX×MY×MZ fabric of nodes.

1. Router top
=============

1.1 Allocation requests
-----------------------

All requests are formed in stage 2 from registered state of the input units,
the route unit and the output units. The table below gives them for input VC
(p, v). Output VC (o, v) always carries the same VC number as the input VC
that owns it.

.. table:: Requests of input VC (p, v)

   ===================  ===========================================================
   Signal               Condition
   ===================  ===========================================================
   VA request           Front valid, front is a head, no output VC owned, selection
                        valid. The requested port is the selection.
   SA request, owner    Front valid, output VC owned, and the sending rule allows
                        a flit on that output VC. The requested port is the owned
                        port.
   SA request, head     Same as the VA request, marked speculative. The requested
                        port is the selection.
   ===================  ===========================================================

The route unit is given a selection view of the output VCs rather than the
ownership bits alone. An output VC counts as free for selection when it is
unowned or when its owner has its tail at the front of the input VC, because
that tail can leave in the current cycle. The next head can then win the VC
in the following cycle, and packets on one output VC follow each other
without an idle cycle. VC allocation still checks the registered ownership.

A VA grant of (p, v) sets the ownership bit of output VC (selected port, v) in
the output unit and the ownership state of the input VC in the input unit. A
switch grant of a front tail clears both at the end of that cycle, so the
output VC can be granted again in the next cycle.

1.2 Idle flags
--------------

``idle_o[s]`` is high when every input VC of epoch set s is empty on all seven
ports and no output VC of set s has a flit outstanding, the local output
included. It is combinational from registered state and is registered in the
node. With NUM_VCS = 2 set 1 has no VCs and its flag is always high.

1.3 Assertions
--------------

The router and its output units check the invariants below in simulation.

.. table:: Router invariants

   ===========================================  ==========================================
   Invariant                                    Where
   ===========================================  ==========================================
   Each output VC has at most one owner, and    ``sw_router`` (a_one_owner,
   it is owned exactly while an input VC owns   a_owner_matches)
   it
   Ownership is released with the tail          ``sw_router`` (a_released_with_tail,
                                                a_tail_releases_input)
   A flit leaves only on the output its head    ``sw_router`` (a_output_granted)
   owns or is granted in the same cycle
   Input and output grants of the switch        ``sw_router``
   allocator agree
   Outstanding counts stay within 0 to 8 and    ``sw_output_unit`` (a_outstanding_depth,
   cover the flits in stage 3 and on the link,  a_spend_allowed, a_refund_outstanding,
   and no flit is sent unless the rule allows   a_outstanding_covers_in_flight)
   Each class keeps to the sending rule         ``sw_send_rule`` (a_within_rule,
                                                a_vc_depth)
   Crossbar selects are one-hot and every       ``sw_output_unit``, ``sw_xbar``
   input feeds at most one output
   No flit or credit on a link without a        ``sw_mesh`` (a_no_flit_off_edge,
   neighbor                                     a_no_credit_off_edge)
   ===========================================  ==========================================

2. Output unit
==============

One output unit serves each port. It keeps an outstanding count and an
ownership bit per output VC, the stage 3 crossbar select and the link
register. The count is reset to zero, gains one on a switch grant of its VC
and loses one on a returning credit of its VC. Both can happen in one cycle.
A ``sw_send_rule`` instance applies the sending rule of the interface
datasheet (section 3.2) to the next counts, so the send permission and the
free count of every VC are registers. The free count, at most eight, is what
output selection compares. The select is
registered at the switch grant as a one-hot input mask and drives the
crossbar in the next cycle. ``flit_o`` comes straight from the link register,
whose valid, VC and header are reset and whose payload is loaded only with a
flit.

The ports are listed in the following table.

.. table:: sw_output_unit ports (parameter NUM_VCS)

   ==============  ===  =================================  ================================================
   Port            Dir  Type                               Meaning
   ==============  ===  =================================  ================================================
   clk_i, rst_ni   in   logic
   va_grant_i      in   [NUM_VCS-1:0]                      Output VC v is granted to a packet (stage 2)
   sa_grant_i      in   logic                              A flit is switched to this output (stage 2)
   sa_in_onehot_i  in   sw_port_mask_t                     Input port of that flit, one-hot
   sa_vc_i         in   [VC_W-1:0]                         Its VC
   sa_tail_i       in   logic                              It is a tail, which frees the VC
   credit_i        in   sw_credit_t                        Credit from the downstream router or NI
   xb_sel_o        out  sw_port_mask_t                     Registered crossbar select for stage 3
   xb_flit_i       in   sw_flit_t                          Crossed flit with the next route mask
   flit_o          out  sw_flit_t                          Link register
   free_o          out  [NUM_VCS-1:0]                      Output VC owned by no packet (registered)
   credit_ok_o     out  [NUM_VCS-1:0]                      The rule allows a flit on VC v (registered)
   vc_idle_o       out  [NUM_VCS-1:0]                      No flit of VC v outstanding (registered)
   free_count_o    out  [NUM_VCS-1:0][CREDIT_W-1:0]        Free counts, 0 to 8 (registered)
   ==============  ===  =================================  ================================================

The link VC is taken from the registered grant, and the VC and valid of the
crossed flit are only compared with it by assertions.

3. Crossbar
===========

The crossbar is seven AND-OR multiplexers, one per output, each selecting
the stage 3 read flit (``rd_flit_o``) of one input unit. The crossed header
goes to the route unit (``xb_header_i``), and for a head flit the route mask
is replaced with the route unit's ``next_mask_o`` for that output before the
flit enters the link register. The route unit gives the local output a zero
mask, which the NI ignores.

.. table:: sw_xbar ports

   =============  ===  ===============================  ============================================
   Port           Dir  Type                             Meaning
   =============  ===  ===============================  ============================================
   clk_i, rst_ni  in   logic                            Used by assertions only
   rd_flit_i      in   sw_flit_t [NUM_PORTS-1:0]        Flits read by the input units in stage 3
   xb_sel_i       in   sw_port_mask_t [NUM_PORTS-1:0]   One-hot input select per output, zero if idle
   xb_header_o    out  sw_header_t [NUM_PORTS-1:0]      Crossed header per output
   next_mask_i    in   sw_port_mask_t [NUM_PORTS-1:0]   Route mask for the router beyond each output
   xb_flit_o      out  sw_flit_t [NUM_PORTS-1:0]        Crossed flit per output
   =============  ===  ===============================  ============================================

4. Node top
===========

The node connects router port 6 to the NI, feeds the filtered temperature code
to the NI, the register block and the sideband node, and registers the AND of
the router and NI idle flags for the sideband node. The controller is given
``is_root_i`` high when the strap coordinates are (0,0,0). Its state word is
the net ``ctrl_state``, which the testbench reads.

With THERMAL_EN = 0 the sideband node, the controller and the idle register
are not built. The sideband outputs are zero, the NI and the register block
receive the reset state word, ``ctrl_state`` holds the reset state word, and
the controller status seen by the register block is zero.

5. Reference mesh
=================

The mesh passes ``rst_ni`` through one reset synchronizer that resets every
node. Node k = x + MX·(y + MY·z) is instantiated as ``g_node[k].u_node`` with
its coordinates as straps. The link nets are unpacked arrays indexed by the
sending node and its port, as below.

.. table:: Mesh link nets

   =====================================================  ==========================================
   Declaration                                            Meaning
   =====================================================  ==========================================
   ``sw_flit_t link_flit[NUM_NODES][NUM_DIRS]``           Flit sent by node k on port p
   ``sw_credit_t link_credit[NUM_NODES][NUM_DIRS]``       Credit sent by node k on port p
   ``sw_sb_link_t sb_link[NUM_NODES][NUM_DIRS]``          Sideband link sent by node k on port p
   =====================================================  ==========================================

Node k receives on port p what its neighbor across p sends on the opposite
port. The neighbor of port East is k+1, West k-1, North k+MX, South k-MX, Up
k+MX·MY and Down k-MX·MY. A port without a neighbor receives zero on its flit,
credit and sideband inputs, and the mesh asserts that nothing valid is ever
sent on it.

6. File lists
=============

``rtl/sw_node.f`` lists the node's sources in compile order, and
``rtl/sw_mesh.f`` adds the reset synchronizer and the mesh. Paths are relative
to the repository root, and both lists set ``+incdir+rtl``.
