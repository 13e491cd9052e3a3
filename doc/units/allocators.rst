==========
Allocators
==========

The VC allocator (``sw_vc_alloc``) and the switch allocator (``sw_sw_alloc``)
form router stage 2. Both are combinational from registered inputs, and their
only state is the round-robin order of each arbiter. Every arbiter is an
instance of ``sw_age_arbiter``. The ports of both allocators are listed in the
node microarchitecture, sections 3.4 and 3.5.

1. Arbiter
==========

1.1 Order
---------

``sw_age_arbiter`` grants one of ``NUM_REQS`` requesters. Each requester has a
key made of its class bit (``high_i``) and its age, and the requester with the
largest key wins. Requesters with equal keys are ordered round-robin. The
arbiter is built as a comparison matrix: each pair of requesters is compared
once, and a requester is granted when it beats every other active requester.
No signal passes through the requesters in sequence, so the depth grows with
the logarithm of ``NUM_REQS`` and not with ``NUM_REQS`` itself.

The arbiter has the following ports.

.. table:: sw_age_arbiter ports

   ==============  ===  ===========================  ==================================================
   Port            Dir  Type                         Meaning
   ==============  ===  ===========================  ==================================================
   clk_i, rst_ni   in   logic
   req_i           in   [NUM_REQS-1:0]               Request
   high_i          in   [NUM_REQS-1:0]               Class bit, a set bit beats any age
   age_i           in   [NUM_REQS-1:0][AGE_W-1:0]    Age, the larger wins
   advance_i       in   logic                        The grant was used, move the round-robin order
   grant_o         out  [NUM_REQS-1:0]               One-hot grant, zero only without a request
   ==============  ===  ===========================  ==================================================

1.2 Round-robin state
---------------------

The round-robin order is held as one bit per requester. A requester whose bit
is set comes first, and within each group the lower index comes first. When
``advance_i`` is asserted, the bits above the granted index are set and all
others are cleared, so the requester after the winner comes first in the next
cycle. Reset clears all bits, which puts requester 0 first. Every value of
the register gives a strict order.

2. VC allocator
===============

The VC allocator holds one arbiter per output VC (o, v), 28 in the default
build and 14 with two VCs. The candidates of output VC (o, v) are the input
VCs (p, v) with ``req_i[p][v]`` set and ``req_port_i[p][v]`` equal to o, so an
output VC is only ever given to an input VC of the same number. The class bit
is not used, and the oldest candidate wins.

The winner is granted when the output VC is free (``out_free_i``) and has a
credit (``out_credit_ok_i``). Because an input VC asks for exactly one output
VC, ``grant_o[p][v]`` identifies the grant completely. The round-robin order
of an output VC moves only when it is granted.

3. Switch allocator
===================

3.1 Stages
----------

The switch allocator is input-first and separable. Its stages are as follows.

.. table:: Switch allocation steps

   =====  =================  ==============================================================
   Step   Arbiters           Work
   =====  =================  ==============================================================
   A      7, NUM_VCS inputs  Each input port picks one of its requesting VCs
   B      7, 7 inputs        Each output port picks one input among the stage A winners
                             that requested it
   Drop   none               A speculative stage B winner without its VC grant is removed
   =====  =================  ==============================================================

In both arbiter stages the class bit is set for non-speculative requests
(``req_spec_i`` low), so a VC that owns its output VC beats a head that does
not. The age decides next, then the round-robin order.

3.2 Final grants
----------------

A stage B winner whose VC is speculative and whose ``va_grant_i`` bit is low
is dropped from both the input and the output view. The output is left idle
in that cycle, because another input cannot be granted in its place without
a second pass. Every other stage B winner is a final grant.

The grant outputs are consistent: ``out_grant_o[o]`` is set with
``out_grant_in_o[o]`` = p and ``out_grant_vc_o[o]`` = v exactly when
``in_grant_o[p]`` is set with ``in_grant_vc_o[p]`` = v and
``req_port_i[p][v]`` = o. ``in_grant_vc_o``, ``out_grant_in_o`` and
``out_grant_vc_o`` carry no meaning while their grant bit is low.

The stage A order of an input moves only on a final grant of that input, and
the stage B order of an output only on a final grant of that output. A stage
A winner that loses in stage B is therefore offered again in the next cycle.

3.3 Timing
----------

The port decode of every request is computed from the inputs in parallel
with stage A, so stage B takes its candidates from an AND-OR with the stage A
grant. The VC allocator runs in parallel with both stages and meets the
switch allocator only at the drop.

4. Fairness
===========

Ages saturate at 15, so requesters that have waited long enough compare equal
and the round-robin order decides. While a request is held at age 15, only a
requester ahead of it in the round-robin order can win, and the order then
moves past that winner. This gives the following bounds.

.. table:: Wait bounds at saturated age

   ================  ====================================================================
   Arbiter           Grants to others that can come first
   ================  ====================================================================
   VA, output VC     6 grants of that output VC, while the head asks for it
   SA stage A        NUM_VCS-1 final grants of that input, for a non-speculative request
   SA stage B        6 final grants of that output, while the input offers it a
                     non-speculative request
   ================  ====================================================================

A speculative request can lose stage B to non-speculative requests in every
cycle. Its head still progresses, because the VC allocator does not use the
class bit, and once it owns its output VC its request is non-speculative.

5. Assertions
=============

Each module checks the following properties with ``SW_ASSERT``.

.. table:: Allocator assertions

   ==============  ================================================================
   Module          Property
   ==============  ================================================================
   sw_age_arbiter  Grant one-hot or zero, only to requesters, never zero with a
                   request, advance only with a grant
   sw_vc_alloc     At most one grant per output VC, only to candidates of that
                   output VC, only when it is free and has a credit, grants known
   sw_sw_alloc     At most one final grant per input and per output, only to
                   requesters, input and output views consistent, no speculative
                   final grant without its VC grant, grants known
   ==============  ================================================================
