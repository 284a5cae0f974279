10.2.1 Access
^^^^^^^^^^^^^

The register file is an APB4 slave with 32-bit data and a 12-bit byte
address, of which bits 1:0 are ignored. Every transfer completes in its
first access cycle. ``pready`` is one copy of the last stage of the reset
synchronizer of ``osd_regs``, so it is low while the block is in reset and
high from edge R on (section 12).
``prdata`` and ``pslverr`` are decoded from ``paddr`` and the register
contents during the access phase, because a transfer whose setup phase was
sampled while the block was still in reset must complete at edge R + 1. A
write takes effect at the end of its access cycle. ``pstrb`` masks the
bytes of a write, and ``pprot`` is ignored. Reads never change a register.

The access types used below are as follows.

.. list-table:: Access types
   :header-rows: 1

   * - Type
     - Read
     - Write
   * - RO
     - value
     - refused with PSLVERR
   * - RW
     - value
     - stored
   * - SH
     - shadow value
     - stored in the shadow set, refused with PSLVERR while the set's APPLY
       is pending
   * - W1S
     - pending flag
     - a 1 sets the flag, a 0 has no effect
   * - W1C
     - value
     - a 1 clears the bit, a 0 has no effect

An address that is not listed, including the pages of contexts ``c >= NSC``,
reads as zero and raises PSLVERR. Bits not listed read as zero and ignore
writes. Values are stored as written, and a value outside a field's range
has the effect the consuming unit gives it.

10.2.2 Global page
^^^^^^^^^^^^^^^^^^

The global page starts at 0x000. Only the slot table and the caps are
shadowed, and the other global controls act directly. ``ACQ_WINDOW``,
``WATCHDOG`` and ``FOE_LIMIT`` are compared with their running counts, so a
value below a count already reached ends the acquisition window, expires
the watchdog or ends the estimator service at the next comparison. A
``WATCHDOG`` of 0 or 1 expires the watchdog at the end of every cycle
without an input beat while the context is not OFF, so the expiry is seen
from the cycle after any gap.
``BACKOFF`` is read when a backoff starts. Reset values are those of the
default build.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Bits
     - Field
     - Reset
   * - 0x000
     - ``ID``
     - RO
     - 31:0
     - identification, ``"OSD"`` and version 1
     - 0x4F534401
   * - 0x004
     - ``BUILD0``
     - RO
     - 2:0, 11:8, 20:16
     - ``nsc``, ``p``, ``ntaps``
     - 0x000B0804
   * - 0x008
     - ``BUILD1``
     - RO
     - 4:0, 11:8
     - ``slot_cycles``, ``lead``
     - 0x00000410
   * - 0x00C
     - ``TABLE_APPLY``
     - W1S
     - 0
     - copy the slot table and caps for the next decision for slot 0
     - 0
   * - 0x010
     - ``SLOT_TABLE0``
     - SH
     - 4n+3, 4n+1:4n
     - slot ``n`` (0 to 7): ``reserved``, ``ctx``
     - 0x0000BA98
   * - 0x014
     - ``SLOT_TABLE1``
     - SH
     - 4n+3, 4n+1:4n
     - slot ``n + 8`` (``n`` 0 to 7): ``reserved``, ``ctx``
     - 0x0000BA98
   * - 0x018
     - ``CAPS``
     - SH
     - 8c+4:8c
     - spare slots per round for context ``c`` (0 to 3)
     - 0x08080808
   * - 0x020
     - ``BACKOFF``
     - RW
     - 7:0, 11:8
     - ``backoff_base`` in rounds, ``backoff_limit`` (largest exponent)
     - 0x00000604
   * - 0x024
     - ``ACQ_WINDOW``
     - RW
     - 15:0
     - acquisition window in rounds
     - 64 (follows ``CFG``)
   * - 0x028
     - ``WATCHDOG``
     - RW
     - 15:0
     - input watchdog limit in cycles
     - 4096
   * - 0x02C
     - ``FOE_LIMIT``
     - RW
     - 15:0
     - estimator service limit in cycles
     - 2048
   * - 0x030
     - ``FOE_THRESH``
     - RW
     - 15:0
     - estimator peak-to-mean threshold
     - 0x0800
   * - 0x034
     - ``SING_THRESH``
     - RW
     - 15:0
     - singularity ratio, 16 fraction bits
     - 0x1999
   * - 0x040
     - ``IRQ_STATUS``
     - RO
     - 3:0
     - bit ``c``: context ``c`` has an enabled pending cause
     - 0

In the default slot table, slots ``s`` and ``s + 8`` are reserved for
context ``s`` for every ``s < NSC`` and the other slots are spare with
``ctx`` 0. ``BUILD0``, ``BUILD1`` and the slot table reset value follow
``CFG``.

The reset value of ``ACQ_WINDOW`` also follows ``CFG``, so that every build
starts with a window of the same length in symbols. A round lasts
``16 * slot_cycles`` cycles, and a lane that takes a beat in every cycle
receives ``p`` symbols per cycle. The default window of 64 rounds then spans
131,072 symbols, 16 superframes. The reset value is the least number of
rounds that spans as many symbols at the build,

``ACQ_WINDOW = ceil(8192 / (slot_cycles * p))``

which is 64 at the default build and at most 4,096 over the ranges of
section 2, within the field. Software that needs the value before reading
the register computes it from ``p`` in ``BUILD0`` and ``slot_cycles`` in
``BUILD1``.

10.2.3 Context pages
^^^^^^^^^^^^^^^^^^^^

Context ``c`` has its page at ``0x100 * (c + 1)``. The offsets below are
relative to it. The SH registers form the context's shadow set, and the
active set is driven to the units as ``osd_ctx_cfg_t``.

.. list-table:: Context registers
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Bits
     - Field
     - Reset
   * - 0x00
     - ``CTRL``
     - SH
     - 0, 1, 2
     - ``enable``, ``mod16``, ``soft_reset``
     - 0
   * - 0x04
     - ``APPLY``
     - W1S
     - 0
     - copy the shadow set (section 10.2.4)
     - 0
   * - 0x08
     - ``STEPS``
     - SH
     - 4:0, 12:8, 20:16
     - ``step_cma``, ``step_rde``, ``step_dd``
     - 0x00070606
   * - 0x0C
     - ``TR_GAINS``
     - SH
     - 4:0, 12:8, 20:16, 28:24
     - ``tr_kp``, ``tr_ki``, ``tr_kp_acq``, ``tr_ki_acq``
     - 0x100B110C
   * - 0x10
     - ``LOOP_GAINS``
     - SH
     - 4:0, 12:8, 20:16, 28:24
     - ``cent_kp``, ``trk_step``, ``ft_gain``, ``cent_ki``
     - 0x090A0804
   * - 0x14
     - ``CPR``
     - SH
     - 5:0, 11:8, 19:16
     - ``cpr_window``, ``slip_pilots``, ``miss_limit``
     - 0x00040320
   * - 0x18
     - ``LLR``
     - SH
     - 7:0, 15:8, 23:16
     - ``llr_scale_qpsk`` (Q3.5), ``hdr_thresh``, ``llr_scale_16qam`` (Q3.5)
     - 0x00806020
   * - 0x1C
     - ``SNR_THRESH``
     - SH
     - 15:0
     - ``snr_thresh``, dB Q8.8 signed
     - 0x00000A00
   * - 0x20
     - ``CMA_THRESH``
     - SH
     - 15:0
     - ``cma_thresh``
     - 0x00003600
   * - 0x24
     - ``CMA_UPDATES``
     - SH
     - 11:0
     - ``cma_updates``
     - 800
   * - 0x28
     - ``SYNC_UPDATES``
     - SH
     - 11:0, 27:16
     - ``rde_updates``, ``dd_updates``
     - 0x00C800C8
   * - 0x2C
     - ``SYNC_THRESH``
     - SH
     - 6:0
     - ``sync_thresh``, header symbols to match of 64
     - 48
   * - 0x30
     - ``TED``
     - SH
     - 5:0, 12:8
     - ``ted_window`` (units of 8 symbols), ``ted_det_shift``
     - 0x00000C20
   * - 0x34
     - ``STEPS_16QAM``
     - SH
     - 4:0, 20:16, 28:24
     - ``step_cma_16qam``, ``step_dd_16qam``, ``trk_step_16qam``
     - 0x09070005
   * - 0x38
     - ``ROT``
     - SH
     - 4:0, 12:8
     - ``rot_step``, ``rot_leak``
     - 0x00000C00
   * - 0x40
     - ``STATE``
     - RO
     - 2:0, 4
     - lock ``state``, ``framed``
     - 0
   * - 0x44
     - ``NCO_WORD``
     - RO
     - 31:0
     - total NCO frequency word
     - 0
   * - 0x48
     - ``FOE_WORD``
     - RO
     - 31:0
     - last frequency estimate
     - 0
   * - 0x4C
     - ``SNR``
     - RO
     - 15:0
     - last superframe SNR, dB Q8.8 signed
     - 0
   * - 0x50
     - ``SLIP_COUNT``
     - RO
     - 15:0
     - pilot slip corrections
     - 0
   * - 0x54
     - ``LOCK_COUNT``
     - RO
     - 15:0, 31:16
     - ``lock_count``, ``lol_count``
     - 0
   * - 0x58
     - ``ATTEMPTS``
     - RO
     - 15:0, 31:16
     - ``attempts``, ``failures``
     - 0
   * - 0x60
     - ``INT_STATUS``
     - W1C
     - 5:0
     - pending causes (section 10.2.5)
     - 0
   * - 0x64
     - ``INT_ENABLE``
     - RW
     - 5:0
     - cause enables
     - 0

The status registers show ``sts[c]`` of the current cycle. The reset
values of the engine steps and loop gains are starting points, and the
scale of ``cma_thresh``, ``FOE_THRESH`` and the loop gains is set by the
consuming units. ``osd_demap`` applies ``llr_scale_16qam`` to beats
demapped as 16QAM and ``llr_scale_qpsk`` to QPSK beats. In the same way a
context whose active ``mod16`` is set uses the steps of ``STEPS_16QAM`` in
place of ``step_cma``, ``step_dd`` and ``trk_step``: ``osd_upd`` selects the
step of an update by the active ``mod16`` of its context, and ``osd_cpr``
takes ``trk_step`` with the rest of its control set. RDE runs for 16QAM
only, so ``step_rde`` has no second copy. The 16QAM tracker step resets one
step smaller than that of QPSK, because the tracker's adaptation noise
costs 16QAM about 0.1 dB at a BER of 1e-2 (``osd_demap`` unit document,
section 4.4). The 16QAM CMA step resets one step larger, because the
smaller constant-modulus error of 16QAM otherwise needs about 40% more
updates to settle at 14 dB. The header search
of ``osd_acq`` takes a start when at least ``sync_thresh`` of its 64 header
symbols match. The timing detector of ``osd_tr`` takes
``8 * ted_window`` symbols per window (0 acts as 1) and drops a window whose
determinant is below ``2^-ted_det_shift`` of the squared window energy.
``ted_window`` should be at least ``3 * p``, because a window that closes
while the previous determinant is still being formed is discarded. The
input rotator of ``osd_mimo`` adapts with the step ``2^-rot_step`` and
leaks toward identity by ``2^-rot_leak`` per update. A ``rot_step`` of 0
holds the rotator at identity, which is the reset, and a ``rot_leak`` of 0
turns the leak off (``osd_mimo`` unit document, section 4).

10.2.4 Shadow copy
^^^^^^^^^^^^^^^^^^

A context's copy is made in every cycle in which its APPLY flag is set and
at least one of the following holds: ``evt[c].sf_boundary`` is high,
``sts[c].state`` is OFF, or ``evt[c].wd_expired`` is high. Because the flag
sets at the end of the write, an OFF or watchdog-expired context copies in
the cycle after the write. At the end of the copy cycle the active set
takes the shadow set, APPLY clears, ``cfg_epoch[c]`` toggles and the
shadow ``soft_reset`` clears. If ``soft_reset`` was set, ``reset_req[c]``
is high for the one cycle after the copy. The shadow set itself keeps its
other values, and no register of the page is changed by the context reset.

``osd_ctx`` raises ``table_take`` in the copy cycle of section 10.1, the
last cycle of slot 15 - ``lead``. When ``TABLE_APPLY`` is set in that cycle,
``osd_regs`` copies the slot table and caps to ``glb_cfg`` at its end and
clears ``TABLE_APPLY``.

10.2.5 Interrupts
^^^^^^^^^^^^^^^^^

Each context has six causes. A cause sets its ``INT_STATUS`` bit at the end
of the cycle in which its condition holds. The previous-cycle values of
``sts[c].state``, ``evt[c].buf_error`` and ``evt[c].wd_expired`` are
registers with reset values OFF, 0 and 0.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Cause
     - Condition
   * - 0
     - entered TRACK
     - ``sts[c].state`` is TRACK and was not in the previous cycle
   * - 1
     - loss of lock
     - ``sts[c].lol`` is high
   * - 2
     - entered BACKOFF
     - ``sts[c].state`` is BACKOFF and was not in the previous cycle
   * - 3
     - buffer error
     - ``evt[c].buf_error`` is high and was low in the previous cycle
   * - 4
     - watchdog expired
     - ``evt[c].wd_expired`` is high and was low in the previous cycle
   * - 5
     - slip
     - ``evt[c].slip`` is high

``sts[c].lol`` is the ``lol[c]`` output of ``osd_ctx``. It is high in the
cycle at whose end a loss of lock is counted, also when ``lol_count`` is
saturated, so the cause still fires once the counter has stopped.

``irq`` is a register, set at the end of every cycle in which any context
has a bit set in both ``INT_STATUS`` and ``INT_ENABLE``. A cause in cycle
``t`` therefore raises ``irq`` in cycle ``t + 2``, and a W1C write that
clears the last enabled bit in cycle ``t`` lowers it in cycle ``t + 2``.

10.2.6 Same-cycle meetings
^^^^^^^^^^^^^^^^^^^^^^^^^^

The outcome of every meeting on one register is given below. A read
returns the register values at the start of its access cycle.

.. list-table:: Register meetings
   :header-rows: 1

   * - Meeting
     - Outcome
   * - write to a shadow register while its APPLY is set, in any cycle
       including the copy cycle
     - PSLVERR, nothing changes, the copy takes the old shadow value
   * - write to a shadow register with APPLY clear, in a boundary cycle
     - the write lands, no copy is made
   * - write that sets APPLY in a boundary cycle
     - the copy waits for the next boundary, or for the next cycle if the
       context is then OFF or its watchdog has expired
   * - write of 1 to APPLY while it is set
     - accepted without error and without effect, so a copy in the same
       cycle still clears APPLY
   * - boundary, OFF and watchdog conditions together
     - one copy
   * - ``soft_reset`` in the copied set
     - ``reset_req`` in the cycle after the copy, the shadow bit reads 0
       from then on
   * - write to the slot table or caps while ``TABLE_APPLY`` is set
     - PSLVERR, nothing changes
   * - write that sets ``TABLE_APPLY`` in the copy cycle of the slot table
     - the copy waits for the same cycle of the next round
   * - interrupt cause and W1C of the same bit
     - the bit stays set
   * - write to ``INT_ENABLE`` and a cause in one cycle
     - the cause sets its bit, and ``irq`` follows the new enable
   * - write to a context's registers in the cycle of its ``reset_req``
     - the write lands, because APPLY cleared at the copy and the context
       reset changes no register
   * - write to a register of one context and a copy or reset of another
     - independent
   * - ``rst_n`` asserted during a transfer
     - ``pready`` drops, the transfer is held and completes in the first
       cycle after edge R, against the reset values
