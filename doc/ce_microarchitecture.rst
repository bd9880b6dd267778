Channel estimator microarchitecture
===================================

The estimator is a chain of four phases that a slot passes through as a token:
the ingress writes the slot's two pilot blocks, the IDFT phase turns them into
taps and measures the noise, the DFT phase turns each user's kept taps into
estimates, and the output unit sends them in the detector's channel-stream
order. A memory sits between each pair of phases, and each memory belongs to
exactly one slot at a time.

::

   s_pil --> [bz_ce_in: framing, ZC, y conj(X)] --> pilot RAMs A, B (8 banks each)
                                                        |
             [bz_ce_idft: S, D, 8 IDFT lanes] --kept taps--> tap RAM (8 banks, in bz_ce_dft)
                   |  noise powers
             [bz_ce_noise: sum, noise_var, level] --> status FIFO
                                                        |
             [bz_ce_dft: threshold, 8 DFT lanes] --estimates--> output RAM (8 banks, in bz_ce_out)
                                                        |
             [bz_ce_out: (k, g, u) order, skid buffer] --> m_chn
   APB <--> [bz_ce_ctrl: registers, descriptor FIFO, status FIFO, counters, irq]

Every unit is clocked by ``clk`` and reset by the synchronized internal reset
(``bz_rst_sync`` in ``bz_ce_top``), which asserts and releases just after a
rising edge. As in the detector, ``pready`` and ``s_pil_tready`` open from a
flip-flop of their unit (``ctrl_live_q``, ``in_live_q``) one edge after the
release, and the same flip-flop gates the APB access and the push into the
ingress buffer.

Signals are named after the unit that drives them: ``ctrl_``, ``in_``,
``idft_``, ``noise_``, ``dft_``, ``out_`` and ``fft_`` for the transform
lanes. Widths and record fields are the localparams
of ``rtl/ce/bz_ce_defs.vh``, register offsets those of ``rtl/ce/bz_ce_regs.vh``.
The estimator reuses the detector's RAM wrappers, FIFO, reset synchronizer and
twiddle table (``bz_xf_twiddle_rom``) unchanged, and builds from its own file
list ``rtl/estimator.f`` without any other detector unit.

The slot token
--------------

A slot is described by a 41-bit record that travels with its token from phase
to phase: erased flag, slot tag, N code, user mask, root q, L, m and T. The
ingress builds it from the descriptor at the head of the queue and sets the
erased flag when the framing rules erase the slot. Each hand-over is a
valid/ready pair (``in_tok_*``, ``idft_tok_*``, ``dft_tok_*``), the record is
held stable while valid is high, and a phase takes a token only when the
memory it writes is free. An erased token takes its turn in every phase so
that status entries and channel packets stay in slot order, but it reads and
writes no memory.

Memories and ownership
----------------------

All memories are one-port ``bz_ram_sp`` banks, read data one cycle after the
read. Each holds one slot, handed on by release pulses:

============== ===================== ============ ================== =========================
Memory         Banks x words x bits  Written by   Read by            Freed by
============== ===================== ============ ================== =========================
Pilot RAM A    8 x 2,048 x 36        ingress      IDFT phase         ``idft_pil_release``
Pilot RAM B    8 x 2,048 x 36        ingress      IDFT phase         ``idft_pil_release``
Tap RAM        8 x 3,072 x 38        IDFT phase   DFT phase          ``dft_tap_release``
Output RAM     8 x 16,384 x 24       DFT phase    output unit        ``out_ram_release``
============== ===================== ============ ================== =========================

Bank ``a`` of every memory holds lane ``a``, which is antenna ``8g + a`` of
group ``g``. The pilot RAMs are addressed ``8k + g`` (beat order), the tap RAM
``48(8g + u) + o`` and the output RAM ``64k + 8g + u`` (stream beat order).
In all, 5.21 Mbit of SRAM.

The rules that keep one owner per memory:

* The ingress accepts the next slot's pilots only after the IDFT phase has
  read the pilot RAMs of the slot before.
* The IDFT phase of the next slot starts only after the DFT phase of the slot
  before has read its last tap, because the threshold level and the taps of
  that slot would otherwise be overwritten.
* The DFT phase of the next slot starts only after the output unit has read
  the last word of the output RAM.
* The IDFT phase of a slot starts only while the status FIFO has room, so its
  entry is never dropped. If firmware lets the FIFO fill, the estimator stops
  there and the pilot stream is held back.

Where two phases share a bank (the IDFT read port of the pilot RAMs, the IDFT
write port of the tap RAM, the DFT write port of the output RAM), the owning
unit multiplexes the port, and the bound checkers assert that the two never
meet in a cycle.

Units
-----

``bz_ce_ctrl`` holds the APB registers, the 4-deep descriptor FIFO and the
4-deep status FIFO, the counters and the interrupt. The head of the
descriptor FIFO is offered to the ingress, which pops it when the slot's first
packet starts or when it erases the slot as skipped. The ingress sees the
head's valid, and the IDFT phase the status FIFO's room, through a flop of its
own, so that no path runs through either unit from port to port. Both
therefore act one cycle after the control unit shows a new head or new room.

The APB response leaves from flops loaded at the end of the setup phase and
cleared in every other cycle, so ``prdata`` and ``pslverr`` are zero outside
the access. A push is refused when the field check fails or when the FIFO is
full in the setup cycle and the ingress does not pop it in that cycle. A pop
in the access cycle comes too late to save the push.

``bz_ce_in`` frames the pilot stream by the tag and length rules of the
interface specification, steps the Zadoff-Chu phase by integer adds modulo 2N
once per subcarrier, and forms ``y conj(X)`` for the eight lanes of every
beat. Each product has a pipeline stage of its own. The products are rounded
to Q16.1 and written to pilot RAM A or B.

``bz_ce_idft`` reads A and B in bit-reversed subcarrier order, forms ``A + B``
or ``A - B`` and feeds eight inverse transform lanes, 16 frames per lane and
slot (eight antenna groups, S then D). Lane outputs leave in tap order, so the
window and offset of a tap follow from its index. Kept taps are written to the
tap RAM, and noise taps are squared and passed to ``bz_ce_noise``, which sums
them exactly and forms ``noise_var`` and the threshold level once the last
noise tap is in. It pushes the status entry and holds the level for the DFT
phase.

``bz_ce_dft`` runs 64 frames per lane and slot (eight groups times eight
users). The first L samples of a frame are the user's kept taps, thresholded
against the level and zeroed for a masked user, and the rest are zeros. Lane
outputs come in bit-reversed subcarrier order, so the output RAM address is
formed from the reversed index. Estimates are rounded and saturated to Q11.0,
and the saturations of each user are counted.

``bz_ce_out`` reads the output RAM in beat order, one beat per cycle while the
sink is ready, through a skid buffer that keeps ``m_chn`` registered and
stable under backpressure.

``bz_ce_fft`` is one transform lane: radix-2^2 single-delay feedback, one
complex sample per cycle, N = 64, 128 or 256. Its parameter ``INVERSE``
selects the forward DFT (natural order in, bit-reversed out) or the inverse
(bit-reversed in, natural out). The lane never stalls, so a frame's outputs
follow its inputs at a fixed latency, and frames can follow each other back to
back.

Phase lengths
-------------

At N = 256 a slot takes 16N = 4,096 cycles of IDFT input, 64N = 16,384 cycles
of DFT input and 64N beats of output, plus the lane and RAM latencies. The
IDFT of the next slot overlaps the output of the slot before, so the estimator
sustains one slot every DFT phase plus output phase, about 33,000 cycles at
N = 256. Slots of eight or more data blocks give it more than that.
