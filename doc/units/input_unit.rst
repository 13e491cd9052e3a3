==========
Input Unit
==========

``sw_input_unit`` terminates one router input link. It buffers the arriving
flits in one class buffer per message class, tracks the state of the flit at the front of every
VC, offers the route unit the heads that may reach the front, and returns one
credit upstream for every flit that leaves. The router holds seven instances,
one per port. Its ports and the parameter ``NUM_VCS`` are listed in section 3.1
of the node microarchitecture.

1. Storage
==========

Each message class has one class buffer (``sw_class_buf``), so the unit holds
two. A class buffer has ``CLASS_SLOTS`` = 10 slots shared by the class's two
epoch VCs (VC c and VC c+2), or ``VC_DEPTH`` = 8 slots for its single VC when
the unit is built with two VCs (THERMAL_EN = 0). The upstream sending rule of
the interface datasheet (section 3.2) keeps every VC within eight flits and
the class within ten, so a write always finds a free slot.

A slot holds the header without its route mask and the payload
(``sw_input_entry_t``, 278 bits). The crossbar replaces the route mask of
every head it passes, so the mask is kept only beside the slot, for
selection. Every slot keeps its own header, so one VC can hold four two-flit
packets with all four headers.

.. table:: Storage per class buffer (THERMAL_EN = 1)

   =========================  ===========  =====  ==============================================
   Array                      Size (bits)  Reset  Contents
   =========================  ===========  =====  ==============================================
   ``u_slots``                10 × 278     no     Header and payload of each slot
   ``g_vc[e].u_link``         10 × 4       no     Slot that follows each slot in VC e
   ``g_vc[e].u_attr``         10 × 9       no     Head, tail and route mask of VC e's slots
   ``used_q``                 10           yes    Slot holds a flit
   =========================  ===========  =====  ==============================================

Every array sits behind the ``sw_ram_2p`` wrapper and stays below 4,096 bits.
A slot is never read before it is written, so the arrays are left out of
reset. Each VC has its own link and attribute arrays, written only with its
own flits, because both VCs read the entry behind their front in every cycle.

1.1 Slot lists
--------------

A write takes the lowest free slot of ``used_q``. The slot is linked behind
the VC's last slot and becomes its new last slot, or its front slot when the
VC is empty. A pop frees the VC's front slot at the end of the cycle, and the
slot behind it becomes the front. The stage 3 read of the popped slot follows
in the next cycle, and a write into that freed slot in the same cycle lands
only at its end, so the read still sees the popped flit.

Each VC keeps its front slot, the slot behind it and its last slot in
registers, with the attributes of its front. The attributes of the entry
behind the front are read from its attribute array at the registered second
slot, and the slot after that from its link array. No array read therefore
lies between a grant and the next front, and selection reads the candidate
behind the front from one array access, as before.

2. State
========

The registers of each class buffer VC and of each input VC are listed below.
All of them are reset by ``rst_ni``.

.. table:: Registers per class buffer VC

   =================  =====  ==========  =========================================================
   Register           Width  Reset       Meaning
   =================  =====  ==========  =========================================================
   ``count_q``        4      0           Flits held, 0 to 8
   ``head_q``         4      0           Front slot
   ``second_q``       4      0           Slot behind the front, valid with two flits or more
   ``tail_q``         4      0           Last slot
   ``front_valid_q``  1      0           Front flit present (``vc_valid_o``)
   ``front_attr_q``   9      0           Head, tail and route mask of the front flit
   =================  =====  ==========  =========================================================

.. table:: Registers per input VC

   =================  =====  ==========  =========================================================
   Register           Width  Reset       Meaning
   =================  =====  ==========  =========================================================
   ``owns_q``         1      0           Front packet owns an output VC (``vc_owns_o``)
   ``out_port_q``     3      East        Port of that output VC (``vc_out_port_o``)
   ``age_q``          4      0           Cycles the front flit has waited (``vc_age_o``)
   ``popped_q``       1      0           A flit left in the previous cycle (``vc_popped_o``)
   =================  =====  ==========  =========================================================

``vc_empty_o`` is decoded from ``count_q``. The unit also holds one stage 3
read register (slot, class, head and tail of the granted flit) and the credit
register that drives ``credit_o``. The credit register also gives the valid
and VC fields of ``rd_flit_o``, whose route mask is zero.

3. Timing
=========

A flit arriving in cycle t and granted the switch in cycle g passes through
the unit as shown in the table below.

.. table:: Events of one flit

   ======  ==================================================================================
   Cycle   Event
   ======  ==================================================================================
   t       ``flit_i`` is written into the lowest free slot of its class buffer and linked
           behind VC ``flit_i.vc``. The candidates of that VC already see it.
   t+1     The flit is at the front if the VC held no other flit, with an age of 0.
   g       ``sa_grant_i`` names the VC. The slot registers, the count and the front advance
           and the front slot is freed at the end of the cycle, and the read slot and the
           credit are registered.
   g+1     ``rd_flit_o`` carries the flit, ``credit_o`` returns one credit for its VC and
           ``vc_popped_o`` is set for that VC. The next front starts with an age of 0.
   ======  ==================================================================================

A flit can be granted in cycle t+1 at the earliest, so it spends three cycles
in the router at zero load. A credit sent in cycle g+1 can be spent upstream
in g+2, and the flit that uses it is written in g+4 at the earliest. Writing
past eight flits of a VC or ten of a class violates the sending rule of the
interface datasheet (section 3.2) and is caught by an assertion.

4. Selection candidates
=======================

The route unit registers one output selection for each of two candidates per
VC, and the pop registered in stage 2 picks one of them (node
microarchitecture, section 2.2). The candidates are computed from registers
and ``flit_i`` only. A candidate is valid when it exists and is a head, and its
mask is the route mask stored with that entry. The source of each candidate is
given in the table below.

.. table:: Candidate sources

   ============  ==================================  ==================================
   Entries held  ``cand_keep_*`` (no flit leaves)    ``cand_pop_*`` (one flit leaves)
   ============  ==================================  ==================================
   0             Arriving flit of the VC, if any     Arriving flit of the VC, if any
   1             Front entry                         Arriving flit of the VC, if any
   2 to 8        Front entry                         Entry behind the front
   ============  ==================================  ==================================

The front registers load the same two records, and the pop of the VC selects
between them at the end of the cycle. The grant therefore reaches only that
last multiplexer and never the candidate outputs.

``cand_pop_*`` has no meaning while the VC is empty, because no flit can leave
it then.

5. Ownership and age
====================

``va_grant_i[v]`` sets ``vc_owns_o[v]`` and loads ``vc_out_port_o[v]`` from
``va_port_i[v]`` at the end of the cycle. The switch grant of a tail clears
ownership at the end of its cycle, so the next packet's head reaches the front
without an output VC. A packet has at least two flits, so a VC grant and the
departure of a tail never meet on one VC in one cycle.

``vc_age_o[v]`` counts the cycles in which the front flit is present and not
granted the switch, and saturates at 15. It returns to 0 when a flit leaves
and stays at 0 while the VC is empty.

6. Assertions
=============

The unit and its class buffers check the rules below in every simulation that
includes them. The checks marked as shadow use state that exists only outside
synthesis.

.. table:: Assertions of the class buffer

   ================================  ==============================================================
   Name                              Rule
   ================================  ==============================================================
   ``a_push_has_slot``               A write finds a free slot
   ``a_push_below_depth``            No VC goes past eight flits
   ``a_pop_nonempty``                A pop names a VC with a front flit
   ``a_pop_slot_used``               The popped slot is in use
   ``a_head_used``, ``a_tail_used``  The front and last slots of a VC are in use
   ``a_second_used``                 The slot behind the front is in use and differs from it
   ``a_front_matches_count``         The front is valid exactly when the count is nonzero
   ``a_used_matches_lists``          Slots in use equal the flits held by both VCs (shadow)
   ``a_used_matches_shadow``         Every slot in use is on exactly one VC's list (shadow)
   ``a_pop_in_order``                A pop takes the oldest slot of the VC with its attributes
                                     (shadow)
   ``a_second_in_order``             The slot behind the front is the second oldest (shadow)
   ``a_tail_in_order``               The last slot is the newest (shadow)
   ``a_fronts_apart``                Two VCs never share a front slot (shadow)
   ================================  ==============================================================

.. table:: Assertions of the input unit

   ================================  ==============================================================
   Name                              Rule
   ================================  ==============================================================
   ``a_flit_vc_range``               An arriving flit names a VC below ``NUM_VCS``
   ``a_grant_vc_range``              A switch grant names a VC below ``NUM_VCS``
   ``a_read_in_order``               The flit read in stage 3 is the oldest of its VC, header and
                                     payload (shadow)
   ``a_arrivals_match_count``        Flits held equal flits written less flits read (shadow)
   ``a_credit_covers_buffer``        Flits held and the credit being returned stay within eight
                                     (shadow)
   ``a_write_framing``               Flits of a VC arrive as head, body, tail, never head and tail
                                     in one flit (shadow)
   ``a_pop_front_valid``             A flit leaves only from a VC with a front entry
   ``a_pop_owned``                   A flit leaves only when its packet owns an output VC or is
                                     granted one in the same cycle
   ``a_va_grant_free_head``          A VC grant goes only to a front head without an output VC
   ``a_va_grant_apart_from_tail``    A VC grant and a tail departure never meet on one VC
   ``a_owns_held_until_tail``        Ownership is cleared only by a tail departure
   ``a_owns_released_by_tail``       A tail departure clears ownership
   ``a_age_idle``                    The age is 0 while the VC is empty
   ``a_credit_after_grant``          A switch grant is followed by a credit in the next cycle
   ``a_credit_vc``                   That credit carries the granted VC
   ``a_credit_only_after_grant``     No credit is sent without a grant in the previous cycle
   ``a_popped_one_hot``              At most one VC reports a departure per cycle
   ``a_read_class_one_hot``          The stage 3 read selects at most one class buffer
   ================================  ==============================================================

Control inputs and outputs are also checked for unknown values outside reset.
Cover points record a full VC, a full class buffer, a write and a departure on
one VC in one cycle, and four heads held in one VC.

The formal proof of the unit (``dv/formal/fv_input_unit``) shows by
k-induction, with the upstream keeping to the sending rule, that every flit
is read out once and in order with its header and payload, that no slot is
lost or used twice, and that a VC never holds more flits than its upstream has
outstanding. The unit has no simulation testbench of its own in the project.
