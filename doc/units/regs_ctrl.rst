==============================================
Register Block and Regulation Controller
==============================================

Every node holds one register block (``sw_regs``) and one regulation
controller (``sw_ctrl``). The register block is the node's APB slave. It
reports the node's identity, the received state word and the NI errors, raises
the interrupt, and in the root node of a THERMAL_EN = 1 build it also holds the
controller's configuration and status. The controller is built in every node
of a thermal build but acts only where ``is_root_i`` is high. Elsewhere its
word stays at the reset state word. With THERMAL_EN = 0 the node top does not
instantiate the controller and ties ``ctrl_status_i`` and
``ctrl_drain_stall_i`` to zero.

The register map, the refused writes and the simultaneous events are those of
the interface datasheet, sections 7 and 10. This section adds the port lists
and the cycle behavior that the datasheet leaves to the design.

1. sw_regs
==========

1.1 Parameters and ports
------------------------

The block takes the parameters MX, MY, MZ, THERMAL_EN and NONMINIMAL_EN of
the node. Its ports are listed below.

.. table:: sw_regs ports

   ======================  ===  ==================  =============================================================
   Port                    Dir  Type                Meaning
   ======================  ===  ==================  =============================================================
   clk_i                   in   logic               Node clock
   rst_ni                  in   logic               Node reset, active low
   node_coord_i            in   sw_coord_t          Strap coordinates
   psel_i                  in   logic               APB select
   penable_i               in   logic               APB access phase
   pwrite_i                in   logic               APB write
   paddr_i                 in   [11:0]              APB byte address
   pwdata_i                in   [31:0]              APB write data
   pstrb_i                 in   [3:0]               APB write strobes
   pprot_i                 in   [2:0]               APB protection, ignored
   prdata_o                out  [31:0]              APB read data (registered)
   pready_o                out  logic               APB ready (registered)
   pslverr_o               out  logic               APB error (registered)
   state_i                 in   sw_state_word_t     State word received by the sideband node
   ni_epoch_i              in   logic               Epoch adopted by the NI
   ni_throttle_active_i    in   logic               NI injection is being limited
   temp_i                  in   [TEMP_W-1:0]        Filtered temperature code of the node
   ni_err_runt_i           in   logic               One-cycle pulse per runt packet
   ni_err_long_i           in   logic               One-cycle pulse per over-long packet
   ni_err_dest_i           in   logic               One-cycle pulse per bad destination
   cfg_o                   out  sw_ctrl_cfg_t       Controller configuration (registered)
   ctrl_status_i           in   sw_ctrl_status_t    Controller status
   ctrl_drain_stall_i      in   logic               One-cycle drain-stall pulse of the controller
   irq_o                   out  logic               Interrupt, level (registered)
   ======================  ===  ==================  =============================================================

In the mesh, ``state_i`` is the sideband node's ``state_o``, the three error
pulses and ``ni_epoch_i`` and ``ni_throttle_active_i`` come from the NI, and
``cfg_o``, ``ctrl_status_i`` and ``ctrl_drain_stall_i`` connect to the
controller.

1.2 APB timing
--------------

PREADY is a flag register that is reset low and set at the first rising edge
out of reset, so it is low in reset and in the first cycle after it, and high
from then on. The slave has no other wait state.
Address decoding and the write checks run in the setup phase, and their
results are registered. PRDATA and PSLVERR are therefore flop outputs that are
valid in the access phase. A read returns the register value of the setup
cycle. A write takes effect at the end of the access cycle, so a read or write
in the next transfer sees it. An access phase that no setup phase preceded is
a protocol error. It completes when PREADY is high, with PRDATA zero and
PSLVERR low, and writes nothing, because the flops behind both outputs are
loaded only in a setup phase.

1.3 Register behavior
---------------------

A write to the controller registers (0x020 to 0x03C) outside an active
controller has no effect and completes without PSLVERR, even where the root
would refuse it or where the register is read-only. The PSTRB check applies to
every write, so a partial-strobe write fails at every address. Bits 1:0 of the
address are ignored.

The interrupt status bits are set by the events listed below. A set in the
same cycle as a write-one-to-clear of the same bit leaves the bit set.

.. table:: Interrupt events

   ===========  =====================================================  ================================
   Bit          Event                                                  Built in
   ===========  =====================================================  ================================
   RUNT         ``ni_err_runt_i`` pulse                                 Every node
   LONG         ``ni_err_long_i`` pulse                                 Every node
   DEST         ``ni_err_dest_i`` pulse                                 Every node
   THROTTLE     Rising edge of ``state_i.throttle``                     THERMAL_EN = 1
   DRAIN_STALL  ``ctrl_drain_stall_i`` pulse                            Root node, THERMAL_EN = 1
   ===========  =====================================================  ================================

``irq_o`` is a flop loaded with the OR of status and enable as they will be
after the same clock edge, so it always equals that OR of the register
contents. The error counters are 16 bits and hold at 0xFFFF.

2. sw_ctrl
==========

2.1 Parameters and ports
------------------------

The controller takes MX, MY and MZ. MZ sets L_th of the hot-region-free state,
and MX and MY are used only in the parameter check and the assertions. The
ports are those of the microarchitecture, section 3.8, and are repeated here.

.. table:: sw_ctrl ports

   ==============  ===  ========================  ======================================================
   Port            Dir  Type                      Meaning
   ==============  ===  ========================  ======================================================
   clk_i           in   logic                     Node clock
   rst_ni          in   logic                     Node reset, active low
   is_root_i       in   logic                     Strap coordinates are (0,0,0)
   cfg_i           in   sw_ctrl_cfg_t             Configuration from the register block
   root_idle_i     in   [NUM_EPOCHS-1:0]          Reduced idle flags per epoch set
   root_temp_i     in   [TEMP_W-1:0]              Reduced temperature maximum
   state_o         out  sw_state_word_t           Controller word (registered)
   status_o        out  sw_ctrl_status_t          Status for the register block
   drain_stall_o   out  logic                     One-cycle pulse (registered)
   ==============  ===  ========================  ======================================================

2.2 Sampling
------------

A down counter is loaded with SAMPLE_PERIOD - 1 at each sample, and a sample
is taken in the cycle it reads zero. A SAMPLE_PERIOD write therefore changes
the interval that starts at the next sample. While ENABLE is low no sample is
taken and the counter is reloaded every cycle, so the first sample comes one
full period after ENABLE is set. After reset the counter starts at 1023, one
reset-value period, whatever is written before then. The reduction tree
refills in D + 1 cycles (D = (MX-1) + (MY-1) + (MZ-1), at most 17), so a
change cannot act on idle flags that the tree held in reset.

A sample compares ``root_temp_i`` with T_L and T_S of the same cycle, and
T_L wins when both could apply. The result is applied as follows.

.. table:: Sample outcomes

   ====================================  ============================  ================================================
   Condition                             Sample                        Action
   ====================================  ============================  ================================================
   A change is unconfirmed               max > T_L                     Throttle on, drain-stall pulse
   A change is unconfirmed               max < T_S, a move exists      Throttle off, change held (replaces any held one)
   No change unconfirmed                 max > T_L, a move exists      Routing change
   No change unconfirmed, Th_B, L_th 0   max > T_L                     Throttle on
   No change unconfirmed                 max < T_S, a move exists      Routing change, throttle off
   Any                                   max < T_S, no move (Tr_B)     Throttle off
   Any                                   T_S ≤ max ≤ T_L               None
   ====================================  ============================  ================================================

A move exists for max > T_L unless the state is Th_B with L_th = 0, and for
max < T_S unless the state is Tr_B. The moves themselves are those of the
interface datasheet, section 9, computed from the state of the controller
word. A change counts as unconfirmed while ``drained`` is low and also in the
cycle in which a held change is being applied.

2.3 Changes and confirmation
----------------------------

A routing change writes mode and L_th, inverts the epoch and clears drained
in one clock edge. The old set is the inverse of the current epoch. Drained
is set at the edge after ``root_idle_i`` of the old set is seen high. A held
change is resolved in the first cycle in which drained is high. It is applied
in that cycle if it differs from the current mode and L_th, and dropped
otherwise, so drained stays high for one cycle when a held change follows. A
held change can equal the current state when it was computed in the cycle in
which the previous held change was being applied.

Every node's idle flag for the old set is low until its NI adopts the flip,
and every node's NI had adopted the current epoch before the previous change
was confirmed. The reduction reports flags sampled D + 1 cycles earlier, so
``root_idle_i`` of the old set cannot show a stale high after a flip, and the
controller does not mask it.

2.4 Status
----------

The status fields are defined as follows.

.. table:: Controller status

   =============  ===========================================================================
   Field          Value
   =============  ===========================================================================
   state          The controller word
   change_held    A held change waits for confirmation
   drain_stall    Set with each drain-stall pulse, cleared by the next sample below T_S
   last_max       ``root_temp_i`` at the last sample, 0 after reset
   state_changes  Routing changes applied, 32 bits, holds at the maximum
   drain_cycles   Cycles from the first cycle of the new epoch to the first cycle with
                  drained high, for the last confirmed change (0 after reset)
   temp_max       ``root_temp_i`` of the current cycle
   =============  ===========================================================================

The drain-stall status bit stays set until a sample below T_S because that is
the sample that also turns the throttle off, so the bit reads as "the throttle
was forced on by a stalled drain and has not been released".

3. Assertions
=============

Both units carry the concurrent assertions below. Those marked as
assumptions constrain the inputs and are checked as assertions in simulation.

.. table:: Assertions

   ===========================  ========  =====================================================================
   Name                         Unit      Property
   ===========================  ========  =====================================================================
   m_apb_access_follows_setup   sw_regs   A setup phase is followed by an access phase (assumption)
   m_apb_stable                 sw_regs   Address, direction, data and strobes hold into the access phase
                                          (assumption)
   a_irq_level                  sw_regs   ``irq_o`` equals the OR of status and enable
   a_pslverr_in_access          sw_regs   PSLVERR is high only in an access phase
   a_thresholds_ordered         sw_regs   T_S < T_L at all times, likewise a nonzero period and floor
   a_cfg_fixed_off_root         sw_regs   The configuration keeps its reset value outside an active controller
   a_refused_no_effect          sw_regs   A failed access changes no configuration or enable bit
   a_lone_access_quiet          sw_regs   An access phase without a setup phase gives PSLVERR low and PRDATA
                                          zero
   a_lone_access_no_write       sw_regs   An access phase without a setup phase changes no configuration or
                                          enable bit
   a_pready_in_reset            sw_regs   PREADY is low in reset
   a_pready_first_cycle         sw_regs   PREADY is low in the first cycle out of reset
   a_pready_after_first         sw_regs   PREADY is high from the second cycle out of reset
   a_pready_known               sw_regs   PREADY is known outside reset
   a_one_change_in_flight       sw_ctrl   A routing change happens only while drained is high
   a_drained_rise               sw_ctrl   Drained rises only after the old set's reduced flag was high
   a_no_stale_idle              sw_ctrl   The old set's reduced flag is low for D + 2 cycles after a flip
   a_lth_range                  sw_ctrl   L_th is at most MZ
   a_trb_no_hot_region          sw_ctrl   Tr_B implies L_th = MZ
   a_held_only_while_pending    sw_ctrl   A held change is resolved in the first cycle of confirmation
   a_not_root_idle              sw_ctrl   Outside the root the word is the reset state word
   ===========================  ========  =====================================================================
