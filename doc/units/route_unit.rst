==========
Route Unit
==========

The route unit (``sw_route_unit``) prepares the output selection of every
input VC in stage 1 and computes, in stage 3, the route mask for the router
beyond each output. The routing function itself is a separate combinational
module (``sw_route_fn``), instantiated six times in the route unit and once in
the NI. The ports of both modules are listed in the Sternway-NoC Node
Microarchitecture, sections 3.2 and 3.3, and the behavior they implement is
given in the Sternway-NoC Node Interface Datasheet, sections 4 and 5.2.

1. Routing function
===================

1.1 Structure
-------------

The function is one combinational pass. The distances ex, ey and ez are formed
as signed values one bit wider than the coordinates (4, 4 and 3 bits). Each
axis then gives its sign, and the x and y axes also flag a distance of +1 and
of -1.

The layer of the current node (z mod 4) selects, with one 4:1 multiplexer per
term, the inputs of a single evaluation of the unrotated odd-even rules. The
terms are taken from the mesh axes as follows.

.. table:: Terms of the unrotated model per layer

   =======  ==========  ==========  ===========  ============  ==========  ==========
   z mod 4  e0 > 0      e0 < 0      e0 = 1       Column axis   e1 > 0      e1 < 0
   =======  ==========  ==========  ===========  ============  ==========  ==========
   0        ey > 0      ey < 0      ey = +1      y             ex < 0      ex > 0
   1        ex < 0      ex > 0      ex = -1      x             ey < 0      ey > 0
   2        ey < 0      ey > 0      ey = -1      y             ex > 0      ex < 0
   3        ex > 0      ex < 0      ex = +1      x             ey > 0      ey < 0
   =======  ==========  ==========  ===========  ============  ==========  ==========

The column axis supplies the parity of C' and D' (bit 0 of the mesh
coordinate, since -v and v have the same parity) and the test C'x = S'x. The
primed result (E', W', N', S') is mapped back to mesh ports by a second 4:1
multiplexer, following the rotation table of the datasheet. The vertical rules
of the packet's mode then gate the four lateral bits and add Up, Down or
Local.

In the router, ``cur_i`` is derived from the node's straps, so the layer
multiplexers switch only on static inputs. The path from the header to the
mask is a 4-bit subtraction, one multiplexer level, the odd-even gates and the
final vertical gating.

1.2 Hot region
--------------

A packet is hot-region traffic when NONMINIMAL_EN = 1, Sz ≥ L_th and
Dz ≥ L_th. The comparison is made at the 3-bit width of L_th, so L_th = MZ
never matches. With NONMINIMAL_EN = 0 the term is a constant zero and the
logic of the non-minimal Down move is removed.

2. Output selection
===================

2.1 Structure
-------------

Two tables are formed per VC v, once for all input ports. The first,
``avail[v][o]``, is true when output VC (o, v) is owned by no packet and has a
credit. The second, ``prefer[v][a][b]``, is true when output a wins over
output b, that is when a has more credits, or equal credits and an earlier
place in the tie order Down, East, West, North, South, Up, Local. Local never
meets another port, because it only appears alone in a mask.

Each input VC has two selectors, one for the keep candidate and one for the
pop candidate, so the unit contains 14 × NUM_VCS of them. A selector ANDs its
candidate mask with ``avail`` and picks the eligible output that is preferred
over every other eligible output. The preference is a strict total order, so
exactly one output is picked whenever one is eligible. The selection is valid
when the candidate is valid and some output is eligible. The pick is encoded
to ``sw_port_e`` before the register, to keep the encoder out of stage 2.

From the credit registers the path is a 3-bit comparator, a 7-input AND and a
7-to-3 encoder. A candidate mask can come straight from the link through the
input unit, and in that case the link wire shares stage 1 with the AND and
the encoder only.

2.2 Registers
-------------

The selection registers are listed below. Both are reset by ``rst_ni``.

.. table:: Route unit registers

   ============  ========================  =========  =========================================
   Register      Bits                      Reset      Content
   ============  ========================  =========  =========================================
   sel_valid_q   2 × 7 × NUM_VCS           0          Selection valid, keep and pop candidates
   sel_port_q    2 × 7 × NUM_VCS × 3       0 (East)   Selected output port
   ============  ========================  =========  =========================================

2.3 Stage 2
-----------

In stage 2, ``sel_valid_o`` and ``sel_port_o`` of input VC (p, v) come from
the registered pop selection when ``vc_popped_i[p][v]`` is set and from the
registered keep selection otherwise. This 2:1 multiplexer is the only logic of
the unit in stage 2.

3. Next-hop masks
=================

For each output o from 0 to 5 one ``sw_route_fn`` evaluates the header
crossing to that output (``xb_header_i[o]``) at the neighbor's coordinates.
The neighbor is ``node_coord_i`` with one field incremented or decremented,
for example x + 1 for East and z - 1 for Down. The field wraps at its width,
so the mask computed for an output at the mesh edge is meaningless. It is
never used, because that output is tied off and never selected.
``next_mask_o[6]`` (Local) is zero, because a packet leaving through the local
output needs no further mask.

4. Assertions
=============

The route unit carries the concurrent assertions below. They are compiled out
when ``SYNTHESIS`` is defined. The routing function is purely combinational
and has no assertions of its own, so its results are checked here, both as
candidate masks and as next-hop masks.

.. table:: Route unit assertions

   =========================  ========================================================================
   Assertion                  Property
   =========================  ========================================================================
   a_pick_single              A valid selection picks exactly one port
   a_pick_in_mask             The selected port is in the candidate mask
   a_pick_free                The selected output VC is owned by no packet in the selecting cycle
   a_pick_credit              The selected output VC has a credit in the selecting cycle
   a_pick_needs_cand          No selection is valid without a valid candidate
   a_pick_made                A valid candidate with an eligible port in its mask gets a selection
   a_pick_best                No eligible port of the mask has more credits than the selected one,
                              or as many credits and an earlier place in the tie order
   a_cand_mask_nonempty       A valid candidate mask is not empty
   a_cand_local_alone         Local appears in a candidate mask only alone
   a_next_local_at_dst        The next-hop mask is Local alone when the neighbor is the destination
   a_next_mask_nonempty       Otherwise the next-hop mask is not empty and excludes Local
   a_sel_valid_known          ``sel_valid_o`` is never unknown out of reset
   =========================  ========================================================================

The next-hop checks are skipped while the header is unknown, because the
header offered to an idle output need not be known.
