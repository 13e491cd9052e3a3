==========
Input Unit
==========

``sw_input_unit`` terminates one router input link. It buffers the arriving
flits per virtual channel, tracks the state of the flit at the front of every
VC, offers the route unit the heads that may reach the front, and returns one
credit upstream for every flit that leaves. The router holds seven instances,
one per port. Its ports and the parameter ``NUM_VCS`` are listed in section 3.1
of the node microarchitecture.

1. Storage
==========

Every VC has its own buffer of ``VC_DEPTH`` = 5 entries in a ``sw_ram_2p``
instance. An entry holds the full header and the payload, so every head keeps
its own header and up to three packets (H T H T H) can share one buffer. One
RAM per VC keeps each array within the 4,096-bit limit of the storage rules.

Head, tail and route mask of each entry are also kept in flops beside the
RAM, because the selection candidate behind the front has to be read in the
same cycle as the RAM read of stage 3.

.. table:: Storage per VC

   ===============  ===========  =====  ================================================
   Array            Size (bits)  Reset  Contents
   ===============  ===========  =====  ================================================
   ``u_buffer``     5 × 285      no     Header and payload of each entry
   ``slot_head_q``  5            yes    Entry is a head
   ``slot_tail_q``  5            yes    Entry is a tail
   ``slot_mask_q``  5 × 7        no     Route mask of each entry
   ===============  ===========  =====  ================================================

A slot is never read before it is written, so the RAM and the masks are left
out of reset.

2. State
========

The per-VC registers are listed below. All of them are reset by ``rst_ni``.

.. table:: Per-VC registers

   =================  =====  ==========  =========================================================
   Register           Width  Reset       Meaning
   =================  =====  ==========  =========================================================
   ``wr_ptr_q``       3      0           Slot of the next write, 0 to 4
   ``rd_ptr_q``       3      0           Slot of the front entry, 0 to 4
   ``count_q``        3      0           Entries held, 0 to 5
   ``front_valid_q``  1      0           Front entry present (``vc_valid_o``)
   ``front_head_q``   1      0           Front entry is a head (``vc_head_o``)
   ``front_tail_q``   1      0           Front entry is a tail (``vc_tail_o``)
   ``front_mask_q``   7      0           Route mask of the front entry
   ``empty_q``        1      1           No entry held (``vc_empty_o``)
   ``owns_q``         1      0           Front packet owns an output VC (``vc_owns_o``)
   ``out_port_q``     3      East        Port of that output VC (``vc_out_port_o``)
   ``age_q``          4      0           Cycles the front flit has waited (``vc_age_o``)
   ``popped_q``       1      0           A flit left in the previous cycle (``vc_popped_o``)
   =================  =====  ==========  =========================================================

The unit also holds one stage 3 read register (slot, head and tail of the
granted flit) and the credit register that drives ``credit_o``. The credit
register also gives the valid and VC fields of ``rd_flit_o``.

3. Timing
=========

A flit arriving in cycle t and granted the switch in cycle g passes through
the unit as shown in the table below.

.. table:: Events of one flit

   ======  ==================================================================================
   Cycle   Event
   ======  ==================================================================================
   t       ``flit_i`` is written into slot ``wr_ptr_q`` of VC ``flit_i.vc``. The candidates
           of that VC already see it.
   t+1     The flit is at the front if the VC held no other flit, with an age of 0.
   g       ``sa_grant_i`` names the VC. The pointer, count and front registers advance at the
           end of the cycle, and the read slot and the credit are registered.
   g+1     ``rd_flit_o`` carries the flit, ``credit_o`` returns one credit for its VC and
           ``vc_popped_o`` is set for that VC. The next front starts with an age of 0.
   ======  ==================================================================================

A flit can be granted in cycle t+1 at the earliest, so it spends three cycles
in the router at zero load. A credit sent in cycle g+1 can be spent upstream
in g+2, and the flit that uses it is written in g+4 at the earliest, three
cycles after the slot was read. Writing into a full VC violates the credit
protocol of the interface datasheet (section 3.2) and is caught by an
assertion.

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
   2 to 5        Front entry                         Entry behind the front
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

The unit checks the rules below in every simulation that includes it. The
checks marked as shadow use flops that exist only outside synthesis.

.. table:: Assertions

   ================================  ==============================================================
   Name                              Rule
   ================================  ==============================================================
   ``a_flit_vc_range``               An arriving flit names a VC below ``NUM_VCS``
   ``a_grant_vc_range``              A switch grant names a VC below ``NUM_VCS``
   ``a_push_not_full``               No flit arrives for a VC that holds five
   ``a_no_overwrite``                No write lands in an occupied slot (shadow)
   ``a_busy_matches_count``          Occupied slots equal the count (shadow)
   ``a_count_range``                 The count stays within 0 to 5
   ``a_front_matches_count``         The front is valid exactly when the count is nonzero
   ``a_empty_matches_count``         ``vc_empty_o`` is set exactly when the count is zero
   ``a_front_matches_slot``          The front registers equal the flops of the front slot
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
   ================================  ==============================================================

Control inputs and outputs are also checked for unknown values outside reset.
Cover points record a full VC, a write and a departure on one VC in one
cycle, and three heads held in one buffer.

The unit has no testbench of its own in the project.
