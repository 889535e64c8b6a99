Helike-EC interface specification
=================================

Helike-EC is the receive DSP of a 10BASE-T1L PHY. It takes 12-bit ADC samples at
two per symbol, removes the echo of its own transmit signal with a 192-tap
fractionally spaced echo canceller, equalizes the far-end signal with a 16-tap
FFE and a 48-tap DFE, and hands PAM3 decisions to the PCS. At startup it sends
one period of PN15 and loads the echo taps by cross-correlation on the same
lanes and storage that later run the filter and LMS. This document defines what
is seen at the ports and registers, and every computation that the reference
model must reproduce bit for bit. Where the RTL and this document disagree, this
document decides which one is fixed.

Clock, reset and ports
----------------------

There is one clock (``clk_i``, 75 MHz) and one active-low reset (``rst_ni``),
asserted asynchronously and released synchronously by the integrator. Every port
is synchronous to ``clk_i``. The ADC data and strobe arrive already retimed, so
the block holds no synchronizer. Because there is only one domain, a reset
returns the whole block to the reset values given below. The bank words, sample
delay lines and TX history are data and are not reset. Nothing observable
depends on them before the first correlation pass or the first CONVERGE slot
overwrites them.

While ``rst_ni`` is low every output is driven to zero, so ``pready_o`` is low and
no APB transfer is accepted, no TX request is raised and no decision is valid.

.. list-table:: Ports of ``hek_top``
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - 75 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - active-low reset
   * - ``adc_strobe_i``
     - in
     - 1
     - one-cycle pulse, ``adc_data_i`` holds a new sample in that cycle
   * - ``adc_data_i``
     - in
     - 12
     - two's complement sample, -2048 to 2047
   * - ``dac_strobe_o``
     - out
     - 1
     - one-cycle pulse in slot cycle 2, a new symbol is on ``dac_symbol_o``
   * - ``dac_symbol_o``
     - out
     - 2
     - signed PAM3 symbol (2'b01 = +1, 2'b00 = 0, 2'b11 = -1), held between strobes
   * - ``pcs_tx_req_o``
     - out
     - 1
     - one-cycle pulse in slot cycle 1 of every CONVERGE and DATA slot, the PCS
       symbol is taken in that cycle
   * - ``pcs_tx_symbol_i``
     - in
     - 2
     - signed PAM3 symbol from the PCS, held by the PCS until taken
   * - ``pcs_rx_valid_o``
     - out
     - 1
     - one-cycle pulse, a decision is on ``pcs_rx_symbol_o``
   * - ``pcs_rx_symbol_o``
     - out
     - 2
     - signed PAM3 decision, held between pulses
   * - ``pi_step_o``
     - out
     - 1
     - one-cycle pulse in slot cycle 2, one phase interpolator step
   * - ``pi_dir_o``
     - out
     - 1
     - direction of the step: 0 moves the sampling instant 1/64 symbol later,
       1 moves it earlier
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB3 control
   * - ``paddr_i``
     - in
     - 8
     - byte address, bits 1 and 0 are ignored
   * - ``pwdata_i``
     - in
     - 32
     - write data
   * - ``prdata_o``
     - out
     - 32
     - read data, zero outside a completing read
   * - ``pready_o``
     - out
     - 1
     - transfer completes in this cycle
   * - ``pslverr_o``
     - out
     - 1
     - error response, only with ``pready_o``
   * - ``irq_o``
     - out
     - 1
     - active-high level, the OR of the enabled interrupt status bits

The PCS code 2'b10 is not a PAM3 symbol. It is sent as 0 and sets the
``TX_CODE`` interrupt status bit.

Port timing
~~~~~~~~~~~

The APB master, the PCS and the converters sit beside the block on the same die,
and each side of a port gets a third of the 13.333 ns cycle. Every port but
``clk_i`` is timed against the rising edge of ``clk_i`` with the budgets below,
``rst_ni`` included, and the block is signed off with them at the slow and the
fast corner (``make pnr``).

.. list-table:: Port budgets
   :header-rows: 1

   * - delay outside the block
     - max
     - min
   * - input, after the edge
     - 4.444 ns
     - 0.4 ns
   * - output, before the next edge
     - 4.444 ns
     - -0.4 ns

An input is therefore settled 4.444 ns after the edge and keeps its old value for
0.4 ns, and an output must be settled 4.444 ns before the next edge and keeps its
old value for 0.4 ns after it.

The APB response is the only output that depends on inputs of the same cycle.
``pready_o``, ``pslverr_o`` and ``prdata_o`` are decoded from the APB inputs
through the address decode and read mux of the register file, so these paths
carry both budgets and have the remaining third of the cycle inside the block.

.. list-table:: Outputs that depend on inputs of the same cycle
   :header-rows: 1

   * - output
     - inputs
   * - ``pready_o``
     - ``psel_i``, ``penable_i``, ``rst_ni``
   * - ``pslverr_o``
     - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[7:2]``, ``rst_ni``
   * - ``prdata_o``
     - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[7:2]``

``rst_ni`` reaches ``pready_o`` and ``pslverr_o`` only through the mask that keeps
them low during reset.

Symbol slots
------------

The ADC strobe sets the pace. Strobes alternate between phase 0 and phase 1, and a
phase-0 strobe followed by a phase-1 strobe is a pair. Pairs are numbered in the
order they arrive. Slot *n* runs from the cycle after the phase-1 strobe of pair
*n* - 1 up to and including the cycle of the phase-1 strobe of pair *n*, so both
samples of pair *n* arrive inside slot *n*. The first cycle of a slot is slot
cycle 0.

.. list-table:: Fixed events inside a slot
   :header-rows: 1

   * - slot cycle
     - event
   * - 0
     - the phase of the slot takes effect, the echo filter pass starts
   * - 1
     - ``pcs_tx_req_o`` in CONVERGE and DATA
   * - 2
     - ``dac_strobe_o`` with the slot's TX symbol, ``pi_step_o`` if a step is due
   * - 0 to 7
     - the eight cycles of every echo canceller pass
   * - 8 and 9
     - EC LMS update cycles, where the slot still runs

The TX symbol launched in slot *n* is called x[n]. The DAC strobe always follows
the TX request by one cycle, so after a slot cut short by a spacing violation the
symbol can appear in the next slot's cycle 0. No symbol is lost or repeated. A slot is nominally 10 cycles.
In slave mode, phase steps and the ppm offset make it 9 or 11 now and then. The
allowed spacing is a gap of 4 to 6 cycles between consecutive strobes and 9 to 11
cycles between consecutive phase-1 strobes. A slot of 9 cycles has one update
cycle, a slot of 10 or 11 has two, and slot cycle 10 is idle.

Strobes in consecutive cycles are outside the block's range. The spacing check
flags them, but a sample of such a burst may be lost before its residual is
formed, so that the DC loop and the equalizer never see it, and a slave's main
tap reload at a slot m_c + 4,096 cut that short may not be made.

Pairing starts at reset and again at every entry to QUIET, where the next strobe is
phase 0. Because QUIET is entered at a slot boundary when strobes run, this only
matters after the strobes have stopped. The block cannot tell the ADC's two phases
apart, so after an extra or missing strobe the pairing stays shifted by one sample.
The correlation then simply loads every tap one position over.

Strobe checks run in every phase except IDLE and FAIL. The first strobe seen after
entering a checked phase from IDLE or FAIL arms the gap check, and the first phase-1
strobe arms the pair check. A gap outside 4 to 6 or a pair outside 9 to 11 sets
``STROBE_ERR`` and is a spacing violation (see the phase machine). A gap longer than
6 cycles or a pair longer than 11 is flagged at the strobe that ends it. If no
strobe arrives in 32 consecutive cycles of a checked phase, the phase becomes FAIL
with cause ``STROBE_LOSS`` in the next cycle.

Phase of a pair
~~~~~~~~~~~~~~~

The phase machine changes phase only at slot cycle 0, except for strobe loss and for
START or STOP while no slot starts (below). Every pair belongs to the phase of its
slot, and all per-pair processing follows that phase, even the parts that finish in
a later slot. When the phase changes between slots, each sample follows the phase in
force when it arrives, for the DC loop and the energy blocks, and the equalizer
takes the pair only if its phase-1 sample came in CONVERGE or DATA. A result that
completes with pair *n* can change the phase at the start of slot *n* + 2 at the
earliest (energy blocks), and a result of symbol *m* of the equalizer at the start
of slot *m* + 3 (slicer, MSE, activity). These latencies are exact, so the reference
model reproduces every phase change to the slot.

Transmit path
-------------

.. list-table:: TX symbol by phase
   :header-rows: 1

   * - phase
     - x[n]
   * - IDLE, QUIET, HOLD, BACKOFF, FAIL
     - 0
   * - PROBE, CORRELATE, LOAD
     - PN15
   * - CONVERGE, DATA
     - the PCS symbol taken in slot cycle 1

The PN15 generator is a 15-bit register s. At the first slot of PROBE it is loaded
from ``HEK_PN_SEED``. In every PROBE, CORRELATE and LOAD slot the feedback bit is
f = (s[14] xor s[13]) or (s == 0), the symbol is +1 for f = 1 and -1 for f = 0, and
s becomes {s[13:0], f}. The all-zero state therefore cannot persist. Slots are
counted from the first PROBE slot, which is slot 0 of the attempt and sends x[0].
The probe is the lead-in and the one period, x[0] to x[32862]: PROBE lasts 96 slots
(the lead-in x[0] to x[95]) and CORRELATE the 32,767 slots of the period (x[96] to
x[32862]). Since the sequence repeats every 32,767 symbols, x[m] = x[m + 32767] for
m in 0 to 95. The sequence goes on in LOAD only so that the residual check measures
the cancelled echo.

Every PCS symbol taken is sent exactly once, in the slot that took it. No symbol
is taken outside CONVERGE and DATA.

The DAC must convert x[n] at its first phase-0 conversion instant that falls in or
after the cycle of the ``dac_strobe_o`` pulse. With a 4-cycle strobe gap the
phase-0 sample of pair n is taken in slot cycle 2, the same cycle as the DAC
strobe, so a converter that only takes instants after the strobe's cycle would drop
a symbol now and then at +100 ppm.

Receive front end
-----------------

Each strobe's sample y[n][p] (pair n, phase p) is captured, except in the
bursts that Symbol slots puts outside the block's range. A sample at -2048 or
2047 is a clip. The residual at the echo subtraction point is, in units of
1/256 ADC LSB (Q.8),

    res[n][p] = sat22(256*y[n][p] - dc - est[n][p])

where dc is the DC offset register (20-bit signed Q11.8) and est[n][p] is the echo
estimate (below), which is zero in every slot that is not a filter slot.
``satN`` saturates to an N-bit two's complement value. All shifts ``>>>`` are
arithmetic, so they round towards minus infinity.

DC loop
~~~~~~~

dc is the upper 20 bits of a 32-bit accumulator dc_acc (Q11.20), because the
tracking steps are far below one Q.8 unit. After the residual of a sample is
formed, dc_acc is updated from that same residual:

.. list-table:: DC loop by phase of the pair
   :header-rows: 1

   * - phase
     - update
   * - QUIET
     - dc_acc = sat32(dc_acc + ((res * 4096) >>> 6))
   * - CONVERGE, DATA
     - dc_acc = sat32(dc_acc + ((res * 4096) >>> (DC_SHIFT + 8)))
   * - all others
     - hold

The far end's whole signal is in the residual in CONVERGE and DATA, so the
tracking step there must be near 2^-22 to keep the DC error some 55 dB below the
echo.

At the load pass (below) dc_acc is set to ``dc_seed`` * 4096, which the residuals
of the load-pass slot's own pair already use. dc_acc resets to 0.

AGC
~~~

The AGC code a is six bits, a = {s, m} with shift s = a[5:3] and mantissa
m = a[2:0], for a gain of (8 + m)/8 * 2^s. The equalizer input is

    r[n][p] = sat12((res[n][p] * (8 + m) * 2^s) >>> 11)

The code is loaded from ``AGC_INIT`` at the first CONVERGE slot. From that slot on,
the samples of CONVERGE and DATA pairs form blocks of 64 pairs (128 samples). For
each of the first ``AGC_BLOCKS`` blocks, the sum of abs(r) over the block is taken
and its mean M = sum >>> 7 is compared with ``AGC_TARGET`` (T). If M > T + (T >>> 3)
the code is decremented (not below 0), if M < T - (T >>> 3) it is incremented (not
above 63). The new code applies from the first sample of the next block. After
the last AGC block the code holds. abs(-2048) is 2048.

Energy blocks
~~~~~~~~~~~~~

For the phase machine the front end measures energy in blocks of 64 pairs. For
each sample e = sat12(res >>> 8) and the block value is the sum of e*e over the 128
samples, shifted right by 7 (the mean square in LSB^2, at most 2^22). Block
counting restarts with the pair of the slot in which the phase machine restarts it
(the first slot of QUIET, the first measuring slot of the residual check and the
first slot of HOLD).

Echo canceller
--------------

Tap k (0 to 191) has phase p = k mod 2 and symbol lag j = k div 2. With the
converter latency L (``CONV_LATENCY``, 0 to 7), the estimate for pair n is

    est[n][p] = sum over j = 0..95 of c[2j+p] * x[n - 1 - L - j] + (t_p[n] >>> 8)

where c[k] is bits 27 to 8 of tap k's 28-bit word, a signed Q11.8 value in ADC
LSB, and t_p[n] is the estimate of the echo tail beyond the span (see Echo tail,
0 with ``TAIL_EN`` clear). The sum is exact (27 bits). Tap 0 therefore covers the sample taken L + 1
slots after the launch slot of its symbol. The channel places its echo so that the
hybrid peak falls in the first taps at the default L = 1.

Each word is Q11.16: bits 27 to 8 are the filter's coefficient and bits 7 to 0
exist so that small LMS steps accumulate. During CORRELATE the same word holds a
27-bit signed correlation sum. Lane l (0 to 23) holds taps 8l to 8l + 7.

Word order and the head index
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All lanes rotate together, so in every cycle each lane presents the word with the
same index w at its head, which is tap 8l + w. At slot cycle 0 the head index is h
(three bits). It is reset to 0 at the first PROBE slot, which renames the words, so
an EC readback from that slot until the first correlation pass returns an
unspecified word of the tap's lane. Every pass rotates eight times and leaves h
unchanged. Update cycle u (0 or 1) of a slot presents word (h + u) mod 8 and then
advances, so a slot with k update cycles leaves h + k. Slots without LMS have no
update cycles.

Correlation and load
~~~~~~~~~~~~~~~~~~~~

The correlation window is the 32,767 pairs n = L + 97 to L + 32863, counted from
slot 0 of the attempt. For every pair in the window the whole lag span falls on the
lead-in and the period, so the correlation is cyclic at every lag. The pass for
pair n runs in slot n + 1. For the first pair of the window

    word[k] = y[n][p] * x[n - 1 - L - j]

and for the others word[k] = sat28(word[k] + y[n][p] * x[n - 1 - L - j]), with
raw ADC samples. At the end of the window word[k] holds R[k]. During the window the
per-phase sums S_p of y[n][p] (27-bit) and the number of clipped samples (16-bit,
saturating) are taken.

The slot after the last correlation pass (slot L + 32865) is the sum pass, which
gives for each phase T_p = sum over j of (word[2j+p] >>> 8). Then

    D_p = 32672*S_p - 256*T_p
    Q_p = (D_p * 32865 + 2^29) >>> 30
    C_p = S_p - Q_p

Q_p is 32,768 times the period's DC estimate d. (D_p/32671 in units of 1/32768
LSB, the constant 32,865 being 2^30/32,671 rounded.) The next slot (L + 32866) is
the load pass, which writes word[k] = sat28(2*(word[k] + C_p)) for every tap and,
unless its slot is cut (see Cut slots), sets the DC register to

    dc_seed = sat20((Q_0 + Q_1 + 128) >>> 8)

The coefficients are loaded at the end of slot L + 32866, which is 32,867 + L
slots after probe start.

TDR scan
~~~~~~~~

The next 24 slots (L + 32867 to L + 32890) read lane l = 0 to 23, one lane per slot
in head order. Each word's tap k and its value a = c[k] is a candidate when
k >= ``TDR_START``. A candidate replaces the best when abs(a) > abs(best), or when
abs(a) = abs(best) and k is lower. At the end of the scan ``HEK_TDR`` holds the
best tap's k as LAG and its value as AMPLITUDE and ``TDR_DONE`` is set. With no
candidate LAG reads 255 and AMPLITUDE 0.

The scan also bounds EC readback. An EC word is captured through the tree when it
is at the head in a cycle the tree is free: an update cycle, a slot without a pass
(where the banks make one idle rotation), or an idle rotation when no slot has
started for 11 cycles. While strobes run the capture comes within 32 slots of the
request, the worst case being a request just after its lane's TDR slot with 9-cycle
slots following. When strobes have stopped it comes within 20 cycles. ``HEK_TDR`` resets to LAG 255 and
AMPLITUDE 0 and keeps its value until the next scan ends.

Filter and LMS
~~~~~~~~~~~~~~

A filter slot is a slot from L + 32891 of the attempt on while the phase is LOAD,
HOLD, CONVERGE or DATA. In every other slot est is zero. Slot s runs LMS when s and
s - 1 are both filter slots. With ``EC_FREEZE`` set, and in every slot of HOLD, its
update cycles still rotate the banks and advance h, but leave every word unchanged,
so readback keeps finding each word at the head. The first CONVERGE slot after HOLD
updates with the residual of the last HOLD pair, which has no step of its own, so
it rotates without change too. The error is the residual of pair
s - 1, scaled by the step shift k of that pair:

    g_p = sat28((res[s-1][p] * 256) >>> k)

For a LOAD pair k is ``CHECK_SHIFT``, so the step is 2^-k. For a CONVERGE or DATA
pair k is the gear's SHIFT + 8 (8 to 23). The far end transmits in those phases and
its whole signal is in the residual, so the step must be near 2^-20 to keep the
excess error some 45 dB below the far end's power.

and update cycle u changes every lane's head word, tap k = 8l + w with
w = (h + u) mod 8:

    word[k] = sat28(word[k] + x[s - 2 - L - j] * g_p)

A 10-cycle slot updates 48 coefficients and four such slots refresh all 192. The
updates of a slot happen after its pass, so est[s] uses the words before them.

Echo tail
~~~~~~~~~

On a long line with an open far end the echo is still decaying when it leaves
the 96-symbol span. On the open 1,000 m cable about -30 dB of the echo energy
falls beyond it. The block models that part as one decaying exponential per
phase. A unit state u, shared by both phases, is fed with the symbol that has
just left the span, and each phase p has a gain k_p. Each phase keeps its tail
estimate t_p = k_p * u as a state of its own, so after the load the tail needs
no multiplier. The gain is loaded from the same period as the taps, and from
CONVERGE on it adapts by sign-sign LMS.

All tail values are signed two's complement. The decay of a value z by the pole
is

    decay(z) = z - ((z + 2^(A-1)) >>> A) - ((z + 2^(B-1)) >>> B)

where the term with B is left out when B is 0, so the pole is
r = 1 - 2^-A - 2^-B, without its last term in that case. Both shifts round to
nearest, and the same decay serves u, its warm start included, and t_p. We
round because truncating shifts give u a mean drift, and the load constant
below then no longer removes the DC offset's share of the gain (see What the
gain leaves out).
A and B come from the ``POLE`` field through this table, and NORM is
16,384 * (1 - r^2), which is an integer or is rounded as shown:

.. list-table:: Tail poles
   :header-rows: 1

   * - ``POLE``
     - A
     - B
     - r
     - NORM
   * - 0
     - 4
     - 0
     - 0.937500
     - 1984
   * - 1
     - 5
     - 6
     - 0.953125
     - 1500
   * - 2
     - 5
     - 7
     - 0.960938
     - 1255
   * - 3
     - 5
     - 8
     - 0.964844
     - 1132
   * - 4
     - 5
     - 0
     - 0.968750
     - 1008
   * - 5
     - 6
     - 7
     - 0.976563
     - 759
   * - 6
     - 6
     - 8
     - 0.980469
     - 634
   * - 7
     - 6
     - 9
     - 0.982422
     - 571
   * - 8
     - 6
     - 0
     - 0.984375
     - 508
   * - 9
     - 7
     - 8
     - 0.988281
     - 382
   * - 10
     - 7
     - 9
     - 0.990234
     - 318
   * - 11
     - 7
     - 0
     - 0.992188
     - 255
   * - 12
     - 8
     - 9
     - 0.994141
     - 191
   * - 13
     - 8
     - 0
     - 0.996094
     - 128
   * - 14
     - 9
     - 10
     - 0.997070
     - 96
   * - 15
     - 9
     - 0
     - 0.998047
     - 64

With ``TAIL_EN`` clear, k_p and t_p stay 0 for the whole attempt, so the block
behaves exactly as it does without the tail.

Unit state
^^^^^^^^^^

u is 24 bits wide, Q8.16, so one symbol is 2^16. u[n] denotes the value that
pair n uses. u starts warm at slot L + 96, as if the PN period had already run
once before the lead-in:

    u = 0, then u = sat24(decay(u) + x[m] * 2^16) for m = 32255, 32256, ..., 32766,
    and u[L + 96] is the result

These are the last 512 symbols of the period that starts with x[0], so they
precede x[0] in the cyclic sequence. They follow from ``PN_SEED`` and are sent
only at the end of CORRELATE, so the block computes them ahead, and u[L + 96]
must be ready before slot L + 97. The warm start follows the symbols actually
sent. A ``PN_SEED`` of 0 sends the sequence of state 0x4000 (both give f = 1 and
then state 1), so its warm start is that of 0x4000. A block that finds x[32255]
by stepping the generator back from the seed must therefore start from 0x4000
when the seed is 0, because the all-zero state steps back to itself. From the
next slot on, in every slot of the attempt,

    u[n] = sat24(decay(u[n - 1]) + x[n - 97 - L] * 2^16)

x[n - 97 - L] is the symbol that has just left the span, since est[n][p] uses
x[n - 1 - L - j] for j up to 95. u is not used before slot L + 97. Its 14-bit
rounded form, Q8.6, is

    v[n] = sat14((u[n] + 2^9) >>> 10)

We start u warm because the window is then cyclic for u, as it is for the taps.
Started cold, the products of the window's first few hundred pairs with the
span's own echo bias the gain. With ``PN_SEED`` 0x7FFF that bias is 3.5% of
k_p on the open 1,000 m cable and 0.06 to 0.13 LSB on the cables without a tail
beyond the span, where it costs 21 to 37 dB of initial ERLE. With the reset
``PN_SEED`` it is 0.2% and at most 0.013 LSB, and still costs up to 5.3 dB (``make
twin-tail``, rows cold).

Gain
^^^^

For every pair n of the correlation window, each phase accumulates the raw
sample against u on the FFE's multipliers, which are idle from PROBE to LOAD.
The products of pair n are taken in slot n + 1, together with its correlation
pass. The first pair of the window sets P_p = y[n][p] * v[n], the others

    P_p = sat32(P_p + y[n][p] * v[n])

In slot L + 32867, after the sum pass has given C_p, the gain of each phase
becomes

    K_p = sat14((P_p + 2^15) >>> 16)
    k_p = 4 * sat24(((K_p * NORM) >>> 3) + 4 * C_p - 2 * (C_p >>> A) - 2 * (C_p >>> B))

with the C_p >>> B term left out when B is 0. k_p is 26 bits wide, Q7.18 in ADC
LSB. The load leaves its two lowest bits 0. They exist so that the small steps
of the tail's LMS accumulate, as the lowest bits of the taps' words do. This is
the least-squares gain of the period's samples on u,
k = (1 - r^2) * (P/64 + C_p / a) / 32768 with a = 1 - r. Because u runs
cyclically over the window, the share of the span's echo that the PN's nonzero
mean puts into P_p, and the share of the DC offset, together come to -C_p / a,
and (1 - r^2) / a = 2 - a is a pair of shifts. The correlation part of k_p
saturates at about 8191 * NORM / 2^19 LSB (11.9 LSB at the reset pole), and
one step of K_p is NORM / 2^19 LSB.

Tail estimate
^^^^^^^^^^^^^

t_p is 28 bits wide, Q11.16 in ADC LSB, and takes the gain as k_p >>> 2, which
drops the two lowest bits of k_p. It is set once, for pair L + 32870, to

    t_p[L + 32870] = sat28(((k_p >>> 2) * v[L + 32870]) >>> 6)

and for every later pair of the attempt

    t_p[n] = sat28(decay(w_p) + x[n - 97 - L] * (k_p >>> 2))

where w_p is t_p[n - 1] plus the LMS correction of slot n - 1 if that slot
updates the tail (below), and t_p[n - 1] otherwise, and k_p is its value after
slot n - 1. In every filter slot t_p[n] >>> 8 joins est[n][p] (see the estimate
above) as the start value of the lanes' per-phase accumulator, so the tail takes
no tree input and no cycle. est stays exact in 27 bits, because the taps' part is
below 96 * 2^19 and t_p >>> 8 below 2^19 in magnitude.

LMS of the tail
^^^^^^^^^^^^^^^

Slot s updates the tail when it runs LMS, pair s - 1 is a CONVERGE or DATA pair,
``EC_FREEZE`` is clear in slot cycle 3 of slot s, and ``TAIL_EN`` is set. Slot
cycle 3 is the first cycle in which both residuals of pair s - 1 are in, and
``TAIL_STEP`` is taken in the same cycle, one reading for both phases. So HOLD
pairs, LOAD pairs and the first CONVERGE slot after HOLD update nothing. The
step is 2^-shift LSB with shift = min(``TAIL_STEP``, 18), so the values 19 to
31 act as 18, the smallest step that k_p holds. With
sigma_p = sgn(res[s-1][p]) * sgn(u[s-1]) and sgn(0) = 0,

    k_p = sat26(k_p + sigma_p * 2^(18 - shift))
    w_p = sat28(t_p[s] + sigma_p * (u[s] >>> shift))

so k_p moves by 2^-shift LSB and t_p by the same step times u[s]. t_p then keeps
following k_p * u without a product, within the rounding of the shifts. Take
first a u that decays exactly, with the true pole, as the line's tail does. The
rounded decay of t_p, the shift of u[s] and the two bits that k_p >>> 2 drops
each leave t_p at most 2^-16 LSB off k_p times that u in a pair, and the decay
keeps the sum of these below 3 * 2^-16 / (1 - r) LSB. At the reset pole that is
0.002 LSB, half the step of t_p >>> 8, so t_p keeps its 16 fraction bits. The
block's own u rounds its decay as well, by up to 2^-16 of a symbol in a pair,
and k_p carries that into the product. Measured against k_p times the block's
u, the bound is therefore (3 + abs(k_p)) * 2^-16 / (1 - r) LSB with k_p in LSB,
for example 0.018 LSB at the reset pole with k_p at 24 LSB, which a coarse
``TAIL_STEP`` can reach. A check of t_p against k_p * u in the block's own
arithmetic must allow this wider bound.

Both bounds grow with 1 / (1 - r). At pole 15 the first is 0.023 LSB, six steps
of t_p >>> 8. Even a t_p that stayed that far off for a whole run would add at
most 0.023^2 = 5.5e-4 LSB^2 to the error power. Against the 0.007 LSB^2 of the
line without echo (the smallest error without the tail in the runs below) that
is 0.33 dB, inside the 0.5 dB allowed, and on every other line it is less. The
worst case needs every rounding of many pairs to fall the same way, so a
typical offset is well below it.

When sat26 clips the step of k_p (the exact sum lies outside the 26-bit range),
w_p is t_p[s] for that phase, so t_p does not run away from k_p * u. The update
lands at the next slot start. If no slot follows (a lost strobe or STOP ends the
phase first), it lands at the next slot start whenever that comes, and until
then k_p and t_p read as before.

The loaded gain is already the least-squares one, so the tail's LMS is there to
follow drift. At the reset step 18 k_p can move by 28.6 LSB per second, far
more than a cable's tail drifts with temperature, so the step is set by the
sign-sign noise instead. With the far end transmitting, its signal is nearly all
of the residual and sigma_p is close to a fair coin toss. k_p then walks away
from the loaded gain at random, by about 2^-shift * sqrt(n) LSB after n updates. The
pull back toward the right gain is weak, because a small error in k_p hardly
changes the sign of so large a residual. Over much longer runs the walk settles
where that pull balances it, with a spread that grows with the square root of
the step. The power that t_p adds grows with the square of k_p's error, and so,
within the 50,000 symbols of the converged figure, with the square of the step.

This costs the most on a line without echo. There the error without the tail
is only 0.007 to 0.010 LSB^2 in the runs below, while on the other cables it is
several times larger and hides the same added power. The table gives the loss
of the figure after 50,000 symbols of LMS against the block without a tail, far
end on from HOLD entry, either at the cable table's own level (as
``probe_init`` runs) or 10 dB below the echo. The line without echo has no
ERLE, so its figure is the residual error power below 1 LSB^2, as in
``probe_init``, and it is given for each channel seed. The other rows give the
largest loss of seeds 7, 11 and 13 in each column (``make twin-tail``). The last
column is the twin's run without the tail's LMS, which the register cannot
select, because a ``TAIL_STEP`` of 0 is a step of 1 LSB.

Every figure of the table is the twin's, whose echo canceller runs in double
precision beside the fixed-point tail. ``probe_init`` measures the RTL on the
same cables and seeds, and its figures differ from the twin's seed by seed. At
the former reset step 15, for example, it gave 1.88 dB on the line without echo
at seed 7, where the twin gives 0.55 dB.

.. list-table:: Converged loss from the tail's LMS, far end on (dB)
   :header-rows: 1

   * - cable, far-end level
     - ``TAIL_STEP`` 15
     - 16
     - 17
     - 18
     - no LMS (twin only)
   * - c_noecho, seed 7
     - 0.55
     - 0.18
     - 0.06
     - 0.01
     - 0.00
   * - c_noecho, seed 11
     - 1.43
     - 0.49
     - 0.14
     - 0.04
     - 0.00
   * - c_noecho, seed 13
     - 0.15
     - 0.06
     - 0.02
     - 0.01
     - 0.00
   * - short, table
     - 0.13
     - 0.03
     - 0.01
     - 0.00
     - 0.00
   * - short, 10 dB below
     - 0.10
     - 0.03
     - 0.01
     - 0.00
     - 0.00
   * - c_tail, table
     - 0.05
     - -0.01
     - -0.02
     - -0.02
     - -0.02
   * - c_tail, 10 dB below
     - 0.04
     - 0.00
     - -0.02
     - -0.03
     - -0.03
   * - c300_stub, table
     - 0.13
     - 0.03
     - 0.00
     - 0.00
     - 0.00
   * - c300_stub, 10 dB below
     - 0.15
     - 0.04
     - 0.01
     - 0.00
     - 0.00
   * - c1000, table
     - 0.35
     - 0.08
     - 0.01
     - -0.01
     - -0.01
   * - c1000, 10 dB below
     - 0.36
     - 0.09
     - 0.01
     - -0.01
     - -0.01

At the reset step 18 the line without echo loses at most 0.04 dB, and on the
other cables the loss rounds to 0.00 dB or is a gain, against the 0.5 dB
allowed. ``make twin-tail`` fails when a row at the reset step loses more.
Step 15 loses up to 1.43 dB on the line without echo, and step 16 up to 0.49
dB, which is why the reset step is 18. With the far end silent the converged
ERLE with the tail is never more than 0.01 dB below the figure without it on the
cables without a tail beyond the span, and the figure of the line without echo
never more than 0.02 dB (``make twin-tail``, three seeds, both PN seeds).

Cut slots and failed attempts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

k_p is 0 from slot 0 of the attempt until the load, so a cut slot before slot
L + 32867 leaves it at 0. A cut in slot L + 32867 itself leaves k_p undefined
until slot 0 of the next attempt. A later cut slot makes no update and leaves
k_p as it is. The attempt ends at the next slot start in either case, so u and t_p
are not used again. k_p is set to 0 at slot 0 of every attempt, and after a
failed attempt, STOP or link loss it keeps its value until then. It resets to 0.
The clear lands in slot cycle 1 of slot 0, so in slot cycle 0 of that slot k_p
and ``HEK_TAIL_GAIN`` may still show the previous attempt's gain.

Registers and readback
^^^^^^^^^^^^^^^^^^^^^^

``HEK_TAIL`` holds ``POLE``, ``TAIL_EN`` and ``TAIL_STEP`` and reads back as
written, a ``TAIL_STEP`` of 19 to 31 included. ``HEK_TAIL_GAIN`` returns bits
25 to 10 of k_0 as K0 and of k_1 as K1 (Q7.8). k_p changes only at slot
boundaries, so a read sees the load of slot L + 32867 and the update of an LMS
slot from the first cycle of the next slot on.

What the gain leaves out
^^^^^^^^^^^^^^^^^^^^^^^^

The period's own tail enters the DC estimate as H_tail / 32671 per phase (H_tail
being the sum of that phase's echo beyond the span), and the taps carry the
opposite. The tail's own share of the PN's mean biases k_p by about
-(2 - a) / (32767 * a) of itself (0.26% at the reset pole). Neither is corrected.
Worked out from the open 1,000 m cable's table for a white input, each comes to
about -81 dB of the echo. Noise in the period and the step of K_p leave k_p a few
thousandths of an LSB off zero on a cable without a tail beyond the span. Over
the first 256 filter pairs that adds at most -93 dB of the echo with the reset
``PN_SEED`` (0x0089), and -80 dB with 0x7FFF (``make twin-tail``, fixed-point
tail).

A large ADC offset is not fully removed. Rounding the decay takes out most of
the drift of u, but a small share of the offset still reaches k_p through C_p.
The load pass's constant 32,865 is 2^30/32,671 rounded, 8.8e-6 low, so Q_p
comes out that fraction of the offset low and C_p carries about 0.29 LSB per
LSB of raw offset, which the gain takes with the factor 2 - a. Taking the QUIET
window's offset out of the samples before the product does not help, because
the error sits in C_p. A more exact constant would, at the price of a longer
constant multiply on one of the load pass's thinnest timing paths, and it was
not changed. On the short cable with the reset ``PN_SEED``, a raw
offset of 300 LSB leaves k_p at 0.005 LSB and costs 2.1 dB of initial ERLE
(76.8 against 78.8 dB), and 600 LSB leaves 0.011 LSB and costs 6.4 dB (72.7
against 79.1 dB), about -74 dB of the echo. Truncating shifts would leave 0.013
and 0.028 LSB (70.9 and 65.4 dB). The open 1,000 m cable keeps 48.0 dB initial
at both offsets (``make twin-tail``, rows dc300 and dc600).

Slow poles
^^^^^^^^^^

``POLE`` 12 to 15 are legal, but they have two limits that the faster poles do
not. First, the 512 warm steps leave r^512 of the cold start in u, which is 0.05,
0.14, 0.22 and 0.37 for poles 12 to 15 (0.018 at pole 11). On a cable without a
tail beyond the span that residue biases k_p as a cold start does, only less.
Second, the largest partial sum of v over the window grows with 1 / a, so P_p
saturates partway through the window once the raw DC offset reaches a few
hundred LSB. With ``PN_SEED`` 0x0089 that happens from 1,127 LSB at pole 12
down to 466 LSB at pole 15, and with 0x7FFF from 939 down to 352 LSB (``make
twin-tail``, rows reach). A saturated P_p leaves a false tail on any cable. The
correlation part of k_p also saturates at only 1.0 LSB at pole 15. Firmware should keep ``POLE`` at 11 or
below unless the line is known to need a slower pole and the DC offset is small.

Choice of the tail
^^^^^^^^^^^^^^^^^^

We chose one pole because it needs two shifts per state and no multiplier after
the load. A least-squares fit of one exponential per phase to the open 1,000 m
cable's table already leaves 49.3 dB against a white input, at r = 0.977, and
more poles buy little, because the tail holds the dispersion of the far-end
reflection and a second, opposite reflection one round trip later. The reset
pole 5 (r = 0.9766) is the table's entry nearest that optimum.

The initial ERLE depends on which part of the PN sequence falls into the first
256 filter pairs, because a one-pole tail misses mostly at low frequencies. The
reset ``PN_SEED`` 0x0089 is chosen by a rule, not by its figure: it is the lowest
seed whose first 512 symbols, taken in aligned 32-symbol blocks, have every
block sum within +-8. The sequence that follows the load, which the residual
check and the first filter pairs see, then has no long unbalanced runs. With it
the open 1,000 m cable reaches 48.0 dB initial and 47.8 to 48.2 dB after 50,000
symbols of LMS, far end silent, on three seeds. With 0x7FFF those pairs see the
start of the sequence after the all-ones state, whose long unbalanced runs put
the same cable at 43.5 dB initial (47.2 to 47.5 dB after LMS). Without the tail
it reaches 31.8 dB initial with 0x0089 and 19.8 dB with 0x7FFF.

Over ten seeds on c1000_open (seed 7) the initial ERLE with the tail ranges
from 43.5 dB (0x7FFF) to 52.5 dB (0x0253), and four of the ten stay below 45
dB: 0x7FFF, 0x0001, and 0x0000 and 0x4000, which send the same sequence.
Without the tail the range is 19.7 to 33.8 dB. Note that 0x0253 is the lowest
seed under the other reading of the rule, with sliding instead of aligned
32-symbol windows. After LMS the seeds give 45.0 to 48.4 dB (``make twin-tail``,
PN-seed sweep).

``make twin-tail`` runs the fixed-point tail of this section, the same with u
started cold, its float twin, the block without a tail and the one-pole bound on
every cable, with three channel seeds and both PN seeds, far end silent. It adds
the PN-seed sweep, the rows with a large ADC offset (with truncating shifts for
comparison) and the rows with the far end on, which run the three channel seeds
and the line without echo too. It measures the initial ERLE over the first 256
filter pairs, as ``probe_init`` does, and the converged ERLE over 4,096 pairs
after 50,000 symbols of CONVERGE.

Cut slots
~~~~~~~~~

A slot shorter than 9 cycles, whose phase-1 strobe comes before slot cycle 8, is
cut. This is always a spacing violation, so the phase ends at the next slot start.
The pass of a cut slot stops with the slot and delivers no estimate. est is then
zero for both samples of its pair, even in a filter slot, and the slot has no
update cycles. A cut correlation, sum or load pass leaves the bank words undefined
until the first correlation pass of the next attempt. A cut load pass does not take
``dc_seed``. The DC register and dc_acc keep their values, and both residuals of its
pair use the old dc. A cut TDR slot ends the scan without a result, so ``TDR_DONE``
is not set and ``HEK_TDR`` keeps its value.

Gears
~~~~~

The EC, FFE and DFE each have three gears in a register, each eight bits
{DUR[3:0], SHIFT[3:0]}. For a pair or symbol m of CONVERGE or DATA, with m_c the
first CONVERGE slot, gear 0 applies while m - m_c < 2^DUR0, then gear 1 while
m - m_c < 2^DUR0 + 2^DUR1, then gear 2 for good (the age counters saturate). Every LMS update uses the gear of
the pair whose error drives it. In master mode the FFE and DFE gears count from
m_c + 7,168 instead, so that they start at the same point after the equalizer hold
as in slave mode (the EC gears still count from m_c). A slave's reload (see
Reload from half a symbol off) restarts its FFE and DFE gears at m_c + 4,096. Updates of the hold are
skipped whatever their gear. Pairs of LOAD use the residual check shift
``CHECK_SHIFT`` for the EC.

Equalizer and slicer
--------------------

The equalizer runs on the pairs of CONVERGE and DATA. At the first CONVERGE slot
m_c the FFE taps become a unit main tap (f[``FFE_MAIN``] = 2^18, all others 0, except
the fixed precursor tap of slave mode below), the
DFE taps and the decision history become 0, the FFE sample history becomes 0, the
MSE becomes 2^20 - 1 and the activity window and good-symbol counters restart. Symbols are
numbered like pairs, and r[n][p], d[n] and err[n] are taken as 0 for n < m_c.

When the phase leaves CONVERGE or DATA, the updates still owed are dropped, not
flushed. With N the last pair of CONVERGE or DATA, the FFE applies the updates
driven by err[k] for k <= N - 2 and the DFE those for k <= N - 1, and the later
ones are never applied. Coefficients read back after that hold these updates and
no others. The rule is the same however the phase ends, and when the strobes stop
the last DFE update lands before the FAIL that strobe loss brings. For example,
when link loss makes slot 5,000 the first IDLE slot, N is 4,999 and the last
updates are driven by err[4,997] in the FFE and by err[4,998] in the DFE.

FFE
~~~

The sixteen FFE words f[i] are Q1.18 (20 bits). The product uses bits 19 to 6
(Q1.12). Tap i multiplies u[m][i] = r[m - (i div 2)][1 - (i mod 2)], so even taps
take phase-1 samples and odd taps phase-0 samples.

    z[m] = sat14((sum over i of f[i][19:6] * u[m][i]) >>> 12)

The taps used for z[m] include the updates driven by err[k] for k <= m - 3. The
update driven by err[k] (unless ``FFE_FREEZE``) is

    f[i] = sat20(f[i] - sgn(err[k]) * sgn(u[k][i]) * (abs(u[k][i]) >> shift))

The step is truncated towards zero, because a floor would bias every tap whose
input is often negative while the error sign correlates with it.

In slave mode (the attempt's ``ROLE`` is 1) the precursor taps f[i] with i < M, M the
``FFE_MAIN`` read at m_c (M' after a reload, see Timing recovery), take no update,
and f[M - 2] starts at -3 * 2^13 (-3/32) instead of 0 when M >= 2. The timing loop then has something to hold on to: the
Mueller-Mueller detector below locks the sampling phase where the first precursor at
the slicer is zero, and an FFE that could adapt its precursor taps would zero it at
any phase, so the phase would wander with the taps (see Timing recovery). The fixed
tap of -3/32 puts that lock point on the rising edge of the pulse, where the first
precursor of the line is about 3/32 of the main cursor. For example, with
``FFE_MAIN`` = 3 the slave's taps f[0], f[1] and f[2] never move, f[1] = -24,576
multiplies r[m][0], one symbol after the main tap's r[m - 1][0], and f[3] to f[15]
adapt. In master mode every tap adapts.

DFE, slicer and MSE
~~~~~~~~~~~~~~~~~~~

The 48 DFE words b[1] to b[48] are 16-bit signed, in r units with 4 fraction bits.

    q[m] = sat20(16*z[m] - sum over i = 1..48 of b[i]*d[m-i])
    d[m] = +1 if q[m] > 4096, -1 if q[m] < -4096, else 0
    err[m] = sat20(q[m] - 8192*d[m])

The slicer level A is 512 r units (8192 in q units). The taps used for q[m] include
the updates driven by err[k] for k <= m - 3. The update driven by err[k] (unless
``DFE_FREEZE``) is

    b[i] = sat16(b[i] + sgn(err[k]) * d[k - i] * (256 >>> shift))

The MSE estimate is 20-bit unsigned in r^2 units and resets to 2^20 - 1. With e = sat11(err[m] >>> 4) it
becomes mse = clamp(mse + ((e*e - mse) >>> 6), 0, 2^20 - 1) after each symbol.
Activity counts the nonzero decisions in consecutive windows of 256 symbols from
m_c. A window is active when its count is at least ``ACT_MIN``. Before the first
window ends, the line counts as inactive.

Decisions reach the PCS only in DATA. d[m] is presented with a ``pcs_rx_valid_o``
pulse when pair m belongs to DATA and the phase is still DATA when the decision is
made (slot m + 2). The decision is made in slot m + 2, so a retrain or link loss at
a slot boundary cuts the stream cleanly, with no decision repeated or torn.

Main tap in master mode
~~~~~~~~~~~~~~~~~~~~~~~

In master mode (``ROLE`` = 0) nothing moves the sampling phase, so the far end's
pulse can peak anywhere between two T/2 samples, and a main tap on the weaker phase
can leave the eye closed. The FFE therefore measures both phases over the last 256
pairs of the master's equalizer hold of 8,192 symbols and moves the main tap to the
stronger one:

    A_p = sum over n = m_c + 7,936 .. m_c + 8,191 of abs(r[n][p])     (20-bit unsigned)

With M the ``FFE_MAIN`` read at m_c, the main tap's phase is p_M = 1 - (M mod 2). If
A_(1 - p_M) > A_(p_M), the taps are reloaded as a unit tap at M' = M + 1 (M - 1 when
M is 15), else at M' = M, that is f[M'] = 2^18 and every other tap 0. z[m] for
m >= m_c + 8,192 uses the reloaded taps. A tie keeps M. In master mode the FFE and
DFE skip every update driven by err[k] with k - m_c < 8,192 (in slave mode 1,024,
or 5,120 after a reload, below), so nothing has adapted before the reload. For example, with M = 3 (phase 0),
A_0 = 80,000 and A_1 = 124,000, z[m_c + 8,192] uses f[4] = 2^18 on the phase-1
samples r[m - 2][1].

The far end is a slave whose TX is timed by its own recovered clock. Until its
timing loop has pulled in the frequency offset, the far end's phase at the master
keeps moving, by up to 10^-4 symbol per symbol at 100 ppm. On the 1,000 m cable
at 100 ppm a window that closed a 1,024-symbol hold picked the weaker phase, after
which the master's equalizer never converged (slicer SNR near 9 dB). The window
therefore closes a hold of 8,192 symbols. The slave has heard the master for
7,936 - 2d symbols when the window opens (d the one-way delay, 7,856 on 1,000 m),
and with the default loop gains its phase moved by at most 0.14 symbol in the
8,192 symbols after the window in the double-precision twin (80 runs on the 1,000 m
cable, before the slave's reload of Timing recovery was added).
It is 256 pairs because 64 pairs picked the wrong phase on some seeds of the 1,000 m cable in the double-precision twin. The master's FFE and DFE
gears count from m_c + 7,168 (see Gears), so that the master adapts with the same
schedule after its hold as a slave does.

In slave mode the timing loop moves the sampling instant instead. The main tap
stays at M unless the slave's reload of Timing recovery moves it once.

Timing recovery
---------------

In slave mode (the attempt's ``ROLE`` is 1) a second-order loop moves the sampling
phase so that the far end's
symbols are sampled at the same point of the pulse. Its detector is the
Mueller-Mueller timing function on the slicer input and the decisions:

    u = d[m - 1] * q[m] - d[m] * q[m - 1]

with q and d taken as 0 for symbols before m_c. u is 22-bit signed and is 0 while
the decisions are 0. Its mean is 2/3 of the first postcursor left at the slicer
less 2/3 of the first precursor, in q units. Once the DFE has learned b[1] the postcursor
is gone, so the loop locks where the first precursor is zero, and the fixed
precursor taps of the slave's FFE place that point on the rising edge of the pulse
(see FFE). The loop runs once per symbol m of a CONVERGE or DATA pair with
m - m_c >= 256 in slave mode while ``TIMING_FREEZE`` is 0:

    integ = sat22(integ + u)
    pacc = sat32(pacc + (u <<< g) + integ)

The gain g is ``KI_SHIFT`` while the loop acquires and ``KI_SHIFT`` - ``KP_SHIFT``
(0 when ``KP_SHIFT`` is above ``KI_SHIFT``) once it tracks. The loop acquires from
m_c until the mse after symbol m has been below ``GATE_THR`` for the 1,024
consecutive symbols m - 1,023 to m, and tracks from symbol m + 1 to the end of the
attempt. The symbols are counted from m_c in slave mode whatever ``TIMING_FREEZE``
is, and each symbol is judged against ``GATE_THR`` as for the MSE gate (see
CONVERGE and DATA). The gains and ``TIMING_FREEZE`` for symbol m are those in force
at the phase-1 strobe of pair m.

When pacc >= 2^(14 + KI_SHIFT), 2^(14 + KI_SHIFT) is subtracted and a step later
(``pi_dir_o`` = 0) falls due. When pacc <= -2^(14 + KI_SHIFT), it is added and a
step earlier falls due. A loop step due from symbol m is issued in slot cycle 2 of
the first slot that starts at least 18 cycles after the phase-1 strobe of pair m.
With slots of 9 to 11 cycles that is slot m + 3, because d[m] is made in slot m + 2.
The step is issued in that slot whatever the phase is then. When the strobes stop
before that slot, it is issued in the first slot after they resume. Two loop steps
can meet in one slot only after a slot was cut by an extra strobe or the strobes
stopped. The step of the earlier symbol is then issued and the other is lost, and
a step whose slot ends before its cycle 2 is lost. integ and pacc
are cleared at the first CONVERGE slot, and the loop holds them while it does not
run. With the default ``KI_SHIFT`` of 13 the integrator covers about 240 ppm.

A decision-directed loop needs an equalizer that is already close, while the
equalizer needs a phase that holds still. While the loop acquires, its proportional
term is 2^``KP_SHIFT`` times stronger, so the phase follows the drift closely enough
for the equalizer to converge. Once the mse shows an open eye, the loop settles to
its tracking gain, whose phase jitter is lower. The start of the loop at
m - m_c = 256, the switch after 1,024 symbols below ``GATE_THR`` and the tap of
-3/32 were chosen in the double-precision twin. Over 128 runs (the 1,000 m cable on
five channel seeds at eight far-end phases, and the short, tail and 300 m cables on
two seeds at four phases, all at +100 and -100 ppm), without the reload below,
every run reached DATA with no symbol error and at least 24.8 dB over its first
2,000 DATA symbols. The slowest took 49,554 symbols, just past the CONVERGE timeout
of 49,152 (the tail cable at far-end phase 0.75 and -100 ppm), and the reload was
added for such slow starts. ``make twin-timing`` runs part of this grid. Without the
acquisition gain, 14 of the same 128 runs failed, 11 of them on the 1,000 m cable
at -100 ppm, where the phase ran away.

In slave mode the FFE and DFE skip every update driven by err[k] with
k - m_c < 1,024 (8,192 in master mode, above), and the gear ages count from m_c.
A reload (below) moves both.

A write of ``HEK_STEP`` with REQUEST set requests one manual step in either mode,
which is issued in slot cycle 2 of the first slot that starts at least two cycles
after the write completes (see Collisions on one register for a second request). A
write with REQUEST clear does nothing and leaves a pending request as it is. When a
manual step is issued in a slot in which a loop step is due, the loop's step is
lost. At most one step is issued per slot, and ``pi_dir_o`` holds its value until
the next step.

Reload from half a symbol off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the slave's main-tap sample starts about half a symbol from the pulse peak,
most decisions are wrong and the mean of u is close to zero, so the loop has no
restoring force and the phase can stay there for tens of thousands of symbols.
We do not move the PI out of that point, because the slave's TX would move with it
at the master. The FFE moves its main tap to the other T/2 phase instead, which
shifts the effective sampling point by half a symbol, and the loop pulls in from
there. The slave measures both phases over the 256 pairs before m_c + 4,096, as
the master does before its own reload:

    A_p = sum over n = m_c + 3,840 .. m_c + 4,095 of abs(r[n][p])     (20-bit unsigned)

With M the ``FFE_MAIN`` read at m_c and p_M = 1 - (M mod 2), the slave's FFE is
reloaded when all of these hold:

- the mse after symbol m_c + 4,092 is at least 2^14 (16,384, a fixed value),
- A_(1 - p_M) > A_(p_M), and
- the phase in force at the start of slot m_c + 4,096 is CONVERGE.

z[m] for m >= m_c + 4,096 then uses f[M'] = 2^18 with M' = M + 1 (M - 1 when M
is 15), f[M' - 2] = -3 * 2^13 when M' >= 2, and every other tap 0, and q[m] for
the same symbols uses DFE taps that start from 0. From then on the taps f[i] with
i < M' take no update, and the equalizer hold ends at m - m_c = 5,120 instead of
1,024: the FFE and DFE skip every update driven by err[k] with k - m_c < 5,120,
their gear ages count from m_c + 4,096, and a symbol m >= m_c + 4,095 is past the
hold (see CONVERGE and DATA) only when m - m_c >= 5,120. The decision and sample
histories, the mse, the activity windows, the good-symbol counter and the loop
(integ, pacc and the count of symbols below ``GATE_THR``) carry on, so a loop that
already tracks keeps its tracking gain. A tie, an mse below 2^14 or another
phase at slot m_c + 4,096 (DATA, or the end of the attempt) leaves M, and a
reload made at that slot start stands even if the strobes then stop (for a slot
cut short by strobes in consecutive cycles, see Symbol slots). There is one
check per attempt, so a reloaded slave is never moved back, and the next attempt
starts again from ``FFE_MAIN``. ``TIMING_FREEZE``, ``FFE_FREEZE`` and ``DFE_FREEZE`` do not take
part, because the reload loads taps as the load at m_c does. Master mode keeps its
own rule above.

For example, with M = 3, an mse of 30,000 after symbol m_c + 4,092, A_0 = 60,000
and A_1 = 95,000, z[m_c + 4,096] uses f[4] = 2^18 and f[2] = -24,576, f[0] to
f[3] stay fixed from then on, and the first FFE update is the one driven by
err[m_c + 5,120], at gear 1 as after the hold that follows m_c.

The mse alone is not enough. A slave that starts half a symbol off can escape on
its own shortly before the check. In one twin run the loop had moved the phase by
more than 0.4 symbol by m_c + 3,940, and the mse after m_c + 4,092 was still 18,358
while the sample already sat on the stronger phase. A reload on the mse alone threw
it back, and it took 49,419 symbols. The amplitude test keeps such a slave, and the
mse test keeps a slave whose eye is open at a phase where the other T/2 sample
happens to be the larger. The check sits at m_c + 4,096 because the mse does not
separate the two cases earlier (at m_c + 2,048 it was at least 16,384 in 90 of 112
twin runs, most of which then acquired without help), and because the pull-in
after a reload must be over before the master measures its own main tap, about
8,000 symbols after the slave's m_c. A fixed threshold keeps the rule independent
of ``LOSS_THR``, which firmware may set for link loss alone. The twin's figures are
in the gains row of Settings for two PHYs.

Phase machine
-------------

.. list-table:: Phases
   :header-rows: 1

   * - phase
     - code
     - TX
     - leaves
   * - IDLE
     - 0
     - 0
     - QUIET on START
   * - QUIET
     - 1
     - 0
     - PROBE after a quiet window (master) or after the master's probe and a
       longer quiet window (slave). Failed attempt (``BUSY``) after
       ``QUIET_TIMEOUT`` * 1024 slots
   * - PROBE
     - 2
     - PN
     - CORRELATE after 96 slots
   * - CORRELATE
     - 3
     - PN
     - LOAD after 32,767 slots
   * - LOAD
     - 4
     - PN
     - CONVERGE (slave) or HOLD (master) when the residual check passes. Failed
       attempt on clip or residual
   * - CONVERGE
     - 5
     - PCS
     - DATA after 2^``HOLD_EXP`` good symbols and the MSE gate. Failed attempt
       (``TIMEOUT``) after ``CONV_TIMEOUT`` * 1024 slots, held off while the gate
       waits
   * - DATA
     - 6
     - PCS
     - IDLE on link loss or spacing violation, QUIET on START, IDLE on STOP
   * - BACKOFF
     - 7
     - 0
     - QUIET when the wait ends
   * - FAIL
     - 8
     - 0
     - QUIET on START, IDLE on STOP
   * - HOLD
     - 9
     - 0
     - CONVERGE after ``PEER_BLOCKS`` loud residual blocks. Failed attempt
       (``TIMEOUT``) on a quiet block among them, or after ``PEER_TIMEOUT`` * 1024
       slots without a loud block

QUIET
~~~~~

A block is quiet when its energy is at most ``QUIET_THR``, and loud otherwise. The
decision on a block ending with pair n takes effect at slot n + 2. ``ROLE`` is taken
at QUIET entry and selects one of two rules.

A master (``ROLE`` = 0) counts consecutive quiet blocks, and a loud block resets the
count. PROBE begins when the count reaches ``QUIET_BLOCKS``.

A slave (``ROLE`` = 1) waits for the master's probe and then for the master to fall
silent in HOLD. Line activity already present at QUIET entry, such as a master still
in DATA during a retrain, must not count as a probe, so the slave looks for a
quiet-to-loud change after entry. It steps through four states on the block
decisions:

.. list-table:: Slave QUIET
   :header-rows: 1

   * - state
     - quiet block
     - loud block
   * - SEEK_QUIET (at entry)
     - SEEK_LOUD
     - stays
   * - SEEK_LOUD
     - stays
     - RUN, run count 1
   * - RUN
     - SEEK_LOUD
     - run count + 1, ARMED with quiet count 0 when it reaches 512
   * - ARMED
     - quiet count + 1, PROBE when it reaches ``SLAVE_QUIET``
     - stays with quiet count 0 while the count is 0, else RUN with run count 1

A run of 512 blocks (32,768 pairs) is shorter than any probe seen whole, which
lasts at least 96 + 32,767 + L + 28 + 2^``SETTLE_EXP`` + 64 pairs before the master's
residual check can end it, and longer than any burst of data at a retrain. A loud
block after quiet blocks in ARMED means that the master failed its residual check
and probes again, so the slave must see that probe whole too. A ``SLAVE_QUIET`` of
0 acts as 1. PROBE wins over the QUIET timeout in the same slot.

The slave's QUIET timer restarts whenever it enters RUN, and the timeout does not
run in SEEK_LOUD, so a slave waits for a master's probe as long as it takes. In
SEEK_QUIET, RUN and ARMED the timeout (``BUSY``) applies as in master mode. A
failed attempt of a slave is followed by a BACKOFF of one slot whatever the draw,
because the master alone orders the link and its next probe must find the slave
listening.

HOLD
~~~~

A master whose residual check passes enters HOLD at the slot where a slave would
enter CONVERGE, that is slot n + 2 of the last residual block. TX is silent,
decisions are invalid, the EC keeps filtering with its LMS frozen, the DC loop
holds, and the energy blocks restart at the first HOLD slot. A block of HOLD is
loud when its energy is above ``RESID_THR``. Because the block energy is taken on
the residual, the echo of the master's own last PN symbols is cancelled as well as
in the residual check that has just passed against the same threshold, so it never
counts as the slave.

The first loud block sets a count of loud blocks to 1, and every following block
must be loud and adds 1. A quiet block after the first loud one fails the attempt
with cause ``TIMEOUT``, because the slave has stopped (its residual check failed,
or it was reset). When the count reaches ``PEER_BLOCKS`` (0 acts as 1), CONVERGE
begins at slot n + 2 of that block. While no loud block has come, the attempt fails
with cause ``TIMEOUT`` at the first slot start at which the slots counted from HOLD
entry reach ``PEER_TIMEOUT`` * 1024, and a loud block decided in that slot wins.
This timeout uses no retry: it latches the cause and sets ``ATTEMPT_FAILED``, and
BACKOFF follows with ``RETRIES_LEFT`` unchanged, so a master whose peer starts late
keeps probing until it comes.

Settings for two PHYs
~~~~~~~~~~~~~~~~~~~~~

Both ends of a link are this block, one with ``ROLE`` = 0 and one with ``ROLE`` = 1,
and the master always probes first. For every start order to end in DATA on both
sides, the settings of the two ends must satisfy these relations. d is the one-way
cable delay in symbols (at most 40 for 1,000 m). L, ``SETTLE_EXP``, ``SLAVE_QUIET``
and ``QUIET_TIMEOUT`` are the slave's settings in the first four rows, ``WIDTH``,
``UNIT``, ``QUIET_BLOCKS``, ``PEER_BLOCKS`` and ``PEER_TIMEOUT`` the master's, and in
the fifth row L and ``SETTLE_EXP`` are the master's. In the sixth to ninth rows
``KP_SHIFT``, ``KI_SHIFT``, ``FFE_MAIN`` and ``QUIET_TIMEOUT`` are the slave's and
``CONV_TIMEOUT`` the master's, and the last two rows hold the slave's settings alone.

.. list-table::
   :header-rows: 1

   * - relation
     - why
     - defaults
   * - 64 * ``PEER_BLOCKS`` >= L + 32,891 + 2^``SETTLE_EXP`` + 1,024 + 64
     - the master transmits only after the slave's residual check has ended
     - 35,072 >= 35,004
   * - 64 * ``PEER_BLOCKS`` < L + 32,891 + 2^``SETTLE_EXP`` + 1,024 + 192
     - the slave's CONVERGE faces a silent line for under 192 + 2d symbols, so its
       AGC does not climb on silence and its reload check (see Timing recovery)
       measures the master's signal
     - 35,072 < 35,132
   * - 64 * ``SLAVE_QUIET`` > (2^``WIDTH`` - 1) * ``UNIT`` + 1 + 64 * (``QUIET_BLOCKS`` + 2) + 2d
     - a master that failed its own check probes again before the slave's window
       ends
     - 2,048 > 1,681
   * - 1,024 * ``PEER_TIMEOUT`` > 64 * (``SLAVE_QUIET`` + 3) + 2d
     - an armed slave starts its probe before the master gives up
     - 4,096 > 2,320
   * - 1,024 * ``QUIET_TIMEOUT`` > L + 32,891 + 2^``SETTLE_EXP`` + 1,025 + 64 * (``SLAVE_QUIET`` + 2)
     - an armed slave's timer, restarted when its run began, outlasts the master's
       probe and the slave's own quiet window
     - 65,536 > 37,117
   * - ``KP_SHIFT`` = 3 and ``KI_SHIFT`` = 13
     - with the reload of Timing recovery the slave entered DATA within 10,179
       symbols of m_c in all 224 twin runs of ``make twin-acquire`` (the short,
       300 m and 1,000 m cables on four channel seeds and the tail cable on two, at
       eight far-end phases at m_c, +100 and -100 ppm), with no symbol error and at
       least 24.48 dB over the first 2,000 DATA symbols. 18 of the runs reloaded.
       From m_c + 7,000 on, the sampling phase against the far end's symbols (the
       ppm trend taken out) moved by at most 6.5 steps (0.10 symbol) within any
       2,500 symbols. Without the reload 15 of these runs took 24,057 to 49,601
       symbols and moved by up to 43.9 steps. Other gains were not measured with
       the acquisition gain
     - 3 = 3, 13 = 13
   * - ``FFE_MAIN`` >= 2 in slave mode
     - the slave's FFE has its fixed tap f[``FFE_MAIN`` - 2], without which the loop
       has no lock point on the rising edge (in the twin no run with ``FFE_MAIN`` 0 or 1
       on the 1,000 m cable reached DATA)
     - 3 >= 2
   * - 2^(1 - ``KI_SHIFT``) * 10^6 >= 100
     - the slave's integrator covers the 100 ppm offset (in ppm)
     - 244 >= 100
   * - 1,024 * ``QUIET_TIMEOUT`` > 1,024 * ``CONV_TIMEOUT`` + 64 + 2d
     - a slave that restarts while the master is still in CONVERGE waits in
       SEEK_QUIET until that CONVERGE times out
     - 65,536 > 49,296
   * - L + 2^``SETTLE_EXP`` + 2^``HOLD_EXP`` + 256 * ``GATE_WINDOWS`` + 6,175 <= 60,000
     - a slave whose symbols are good from the end of its equalizer hold, which a
       reload moves to m_c + 5,120, enters DATA within 60,000 symbols of its probe
       end (slot 32,863) even when its MSE gate runs out. The symbols are good only
       once the timing loop has pulled in, which took at most 10,179 symbols from
       m_c in ``make twin-acquire``
     - 40,992 <= 60,000
   * - ``DATA_THR`` <= 15,360
     - a slave whose mse after m_c + 4,092 calls for a reload has no good symbol
       among m_c + 4,093 and 4,094, which are judged before the reload is known
       (the mse falls by at most 1/64 per symbol), so it cannot enter DATA just
       as its taps are reloaded
     - 4,096 <= 15,360

These orders then converge:

- Both STARTs in one slot, or the master first: the master probes after its quiet
  window, the slave arms on that probe, and probes once the master is silent in HOLD.
- The slave first: it waits in SEEK_LOUD, without a timeout, for the master's probe.
- The slave started during the master's probe, or too late to see a quiet block
  before it: it sees no quiet-to-loud change, the master's HOLD times out without
  using a retry, and the master's next probe arms the slave.
- The master started long after the slave, or a slave started long after the
  master: the waiting end keeps waiting (slave) or keeps probing (master) without
  using retries, until the other comes.
- The slave fails its residual check (one retry of the slave): its silence fails
  the master in HOLD (one retry of the master), the slave is back in QUIET after one
  slot, and it arms on the master's next probe.
- The master fails its residual check (one retry of the master): it probes again
  within its backoff and quiet window, before an armed slave's window ends, and the
  slave arms again.
- A retrain from either side: START silences that side, the other sees link loss
  within one activity window and goes to IDLE with ``LINK_DOWN``. Firmware answers
  ``LINK_DOWN`` with START. A slave whose START comes after the master's quiet
  window has ended sees no quiet-to-loud change, and the master's HOLD times out
  once, without using a retry, as above.
- A retrain, reset or link loss of the slave while the master is still in
  CONVERGE: CONVERGE has no link-loss rule, so the master waits for its CONVERGE
  timeout and uses one retry. The slave waits in SEEK_QUIET until the master falls
  silent and arms on the master's next probe. A master that is waiting on its MSE
  gate sees an inactive activity window within 512 + 2d symbols of the slave's
  silence, which is a bad symbol and ends the wait, so the timeout applies as
  before, at once if it has already fallen due.

A slave that reaches CONVERGE waits for the master's first symbols for
64 * ``PEER_BLOCKS`` minus its own probe time plus 2d, under about 200 symbols with
the defaults, well inside its activity and CONVERGE timeouts. Collisions are
resolved by these timeouts and the backoff, never by the timing of two clocks.

The MSE gate adds no relation for ``CONV_TIMEOUT``, because the timeout is held off
while a gate waits and a wait ends within 256 * ``GATE_WINDOWS`` symbols. Its only
cost is time: a master whose gate runs out enters DATA at the latest
256 * ``GATE_WINDOWS`` + 3 slots after the good-symbol count is met, which can be
later than its CONVERGE timeout. The master sends the PCS symbols in CONVERGE as
in DATA, so a slave already in DATA sees no difference while the master waits.

LOAD and the residual check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

LOAD begins after the last period symbol, at slot 32,863. The correlation window
still runs for L + 1 slots, then come the sum pass, the load pass and the TDR scan.
At slot L + 32891 (the first filter slot) the clip count is compared with
``CLIP_LIMIT``. If it is higher, the attempt fails with cause ``CLIP``. Otherwise the
EC filters and adapts with ``CHECK_SHIFT`` for 2^``SETTLE_EXP`` slots. At the next
slot the energy blocks restart, and 16 blocks are measured. A block with energy
above ``RESID_THR`` fails the attempt with cause ``RESIDUAL`` at slot n + 2 (n being
its last pair). When all 16 pass, CONVERGE begins at slot n + 2 of the last block.

CONVERGE and DATA
~~~~~~~~~~~~~~~~~

For each symbol m of a CONVERGE pair, the symbol is good when mse (after m) is below
``DATA_THR``, the latest activity window completed by m was active (a window that
ends with m counts for m), and m is past the equalizer hold (m - m_c >= 1,024 in
slave mode, 8,192 in master mode, and 5,120 for m >= m_c + 4,095 after a slave's
reload, see Timing recovery). DATA can therefore begin no earlier than slot
m_c + 8,192 + 2^``HOLD_EXP`` + 2 in master mode. Without the last condition a master
whose unit main tap already gives a low mse would pass decisions from an equalizer
that does not adapt yet, and its reload would fall inside DATA. A good-symbol
counter counts consecutive good symbols and restarts at 0 on a bad one. At the first
CONVERGE slot it restarts at 0. A symbol m is judged against ``DATA_THR``,
``GATE_THR``, ``GATE_WINDOWS``, ``LOSS_THR`` and ``ACT_MIN`` in slot m + 2, where
its decision is made, at a cycle that is not specified. A write that completes in
that slot may apply to symbol m or only from symbol m + 1 on, so firmware that needs
a given symbol judged by a new value writes it before slot m + 2 starts.

A good-symbol count alone lets a master enter DATA at about 20 dB of slicer SNR,
so DATA entry also waits on the MSE gate. The symbol m0 at which the counter
reaches 2^``HOLD_EXP`` starts the gate's wait, and from m0 on each symbol m of the
wait is checked against these rules in order:

.. list-table:: Symbols of the MSE gate's wait
   :header-rows: 1

   * - symbol m
     - outcome
   * - bad
     - the wait ends without DATA and the counter restarts at 0. A new wait, with a
       fresh bound, starts when the counter reaches 2^``HOLD_EXP`` again
   * - good, and mse (after m) is below ``GATE_THR``
     - DATA begins at slot m + 3 and ``GATE_EXPIRED`` is cleared
   * - good, and the bound runs out at m
     - DATA begins at slot m + 3 and ``GATE_EXPIRED`` is set
   * - good otherwise
     - the wait goes on

The bound counts the ends of activity windows, the symbols with
(m - m_c) mod 256 = 255. It runs out at the first window end m after m0 at which
the number of window ends from m0 + 1 to m is at least ``GATE_WINDOWS``, and at m0
itself when ``GATE_WINDOWS`` is 0 at m0. A wait therefore lasts at most
256 * ``GATE_WINDOWS`` symbols, and a block whose MSE never passes the gate still
enters DATA on the good-symbol count, so a link never fails on the gate alone.
A write during a wait leaves the window ends already counted as counted. The
counter reaches 2^``HOLD_EXP`` when it becomes at least that value, so a
``HOLD_EXP`` lowered below the running count starts the wait at the next good
symbol. Once symbol m has decided DATA, the symbols m + 1 and m + 2 change
nothing: DATA begins at slot m + 3 and ``GATE_EXPIRED`` keeps the value decided
at m.

For example, take a slave with m_c = 0, ``HOLD_EXP`` = 10 and every symbol good
from the end of its equalizer hold. The counter reaches 1,024 at m0 = 2,047, which
is also a window end. With an mse below ``GATE_THR`` there, DATA begins at slot
2,050, as it would without the gate. With ``GATE_WINDOWS`` = 2 and an mse that stays
at or above ``GATE_THR``, the bound runs out at the window end 2,559, and DATA
begins at slot 2,562 with ``GATE_EXPIRED`` set.

The mse is in r^2 units and the slicer level is 512, so a threshold t stands for a
slicer SNR of 10 log10((2/3) * 512^2 / t) dB, and 22 dB is an mse of 1,103. The
default ``GATE_THR`` of 439 is 26.0 dB, and a slave's timing loop ends its
acquisition on the same threshold (see Timing recovery). It sits well above 22 dB
because the mse is a 64-symbol average that scatters by about 0.5 dB about the
true figure, and because the fixed-point equalizer settles a few dB below the double-precision one.
In the master-mode phase sweep of the double-precision twin (``make twin-master``)
every master passed it within 11,165 symbols of m0, against the default bound of
128 windows (32,768 symbols), and had at least 24.9 dB of slicer SNR over its first
2,000 DATA symbols.

The CONVERGE timeout is held off while the gate waits. At a CONVERGE slot start, a
good symbol decided there that starts, continues or ends a wait comes first. The
timeout comes next, and is taken only when no wait was running before that slot
start. The counter update comes last. A timeout that falls due during a wait is
therefore taken at the first slot start after a bad symbol ends the wait, unless
the symbol decided there enters DATA or starts a new wait (possible only with
``HOLD_EXP`` = 0). A wait that starts at the slot start where the timeout falls
due wins in the same way, and the timeout stays due. A wait always ends in DATA or
with a bad symbol, so the hold-off cannot keep CONVERGE going for good.

``GATE_EXPIRED`` in ``HEK_STATUS`` tells firmware how the latest DATA entry came
about. It is written at every DATA entry, cleared when a START takes effect, and
reset to 0. Leaving DATA, a failed attempt and STOP leave it unchanged, so it can
still be read after a link loss. ``LINK_UP`` is set on both kinds of DATA entry.

In DATA, a symbol with mse above ``LOSS_THR``, or an activity window that ends
inactive, is link loss. The phase becomes IDLE at slot m + 3 with cause
``LINK_LOSS`` and ``LINK_DOWN`` set. A spacing violation in DATA also ends in IDLE,
with cause ``SPACING``.

Failed attempts, BACKOFF and FAIL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A failed attempt latches its cause and sets ``ATTEMPT_FAILED``. With retries left,
the count is decremented and BACKOFF begins at the same slot boundary. Otherwise
FAIL begins and ``FAILED`` is set. The HOLD timeout is the one exception: it
always goes to BACKOFF and leaves the count as it is, even at zero. A spacing violation in QUIET, PROBE, CORRELATE,
LOAD, HOLD or CONVERGE is a failed attempt with cause ``SPACING`` at the next slot start.
In BACKOFF it only sets ``STROBE_ERR``.

The backoff LFSR is 16 bits, b = {b[14:0], b[15] xor b[14] xor b[12] xor b[3]}, with
a 1 forced into the feedback when b is 0. It advances at every slot start in every
phase, and the new value shows from slot cycle 0. It is loaded with ``SEED`` at
reset and on every write of ``HEK_BACKOFF`` (see Collisions on one register).

WIDTH and b are taken at the slot where BACKOFF begins, b before that slot's
advance. BACKOFF counts its slots in units of ``UNIT`` slots from its first slot,
and QUIET begins one slot after the unit boundary at which b[WIDTH-1:0] units are
complete, so with a steady ``UNIT`` BACKOFF lasts (b[WIDTH-1:0] * ``UNIT``) + 1
slots. A unit ends with the first of its slots whose count reaches the ``UNIT`` in
force. A change of ``UNIT`` therefore applies to the unit under way, and units
already counted keep their length. A ``UNIT`` of 0 ends the wait at the next unit
boundary, which is the one before the current slot when no slot of the unit under
way has been counted yet. WIDTH 0 gives one slot, and so does every BACKOFF of a
slave (``ROLE`` = 1). For example, with ``SEED`` 0x1234 written two cycles before a
slot start S, WIDTH 4 and ``UNIT`` 1, a BUSY failure at the slot start S + 20 takes
b = 0x2469 (one advance, at S + 10), and BACKOFF lasts 10 slots.

START, STOP and retrain
~~~~~~~~~~~~~~~~~~~~~~~

START reloads the retry count from ``RETRIES`` and clears the cause. START in any
phase enters QUIET, STOP enters IDLE, and STOP wins when both are written together.
A START or STOP takes effect at the first slot start at least two cycles after
the cycle in which the write completes, or 12 cycles after that cycle when no slot
starts before that. When several transitions fall on one slot start, STOP comes
first, then START, then a spacing violation, then the phase's own transitions
(DATA entry and the start or continuation of the MSE gate's wait win over the
CONVERGE timeout, a finished quiet window over the QUIET timeout, and a spacing
violation in DATA over link loss). A START, STOP, spacing violation or strobe loss
during the gate's wait ends it like any other CONVERGE slot, and nothing of the
wait carries over to the next CONVERGE. A command that takes effect in the cycle
that strobe loss is detected wins, and FAIL follows a cycle later if the strobes are
still absent. Strobe loss is not a failed attempt: it uses no retry and sets FAILED
only, even in DATA.

Energy thresholds are compared when the block result arrives, and a result that
arrives in the slot of an energy restart is dropped. When QUIET is entered between
slots, its timer, block count and energy restart begin at the next slot start. A
``QUIET_BLOCKS`` of 0 acts as 1, and a timeout of 0 fails at the first slot start
after the QUIET timer begins, which after an entry between slots is the second slot
start after entry. RETRIES_LEFT resets to 0. Every write of ``HEK_TRAIN`` also
writes RETRIES, which is used at the next START. A START from DATA is a retrain:
decisions stop at that boundary and QUIET begins. The phase machine's timers count
slots, so a phase that waits on slots ends only through strobe loss, START or STOP
when strobes stop.

Fail causes
~~~~~~~~~~~

.. list-table:: Cause codes in ``HEK_STATUS``
   :header-rows: 1

   * - code
     - cause
   * - 0
     - NONE
   * - 1
     - BUSY (no quiet window before the QUIET timeout)
   * - 2
     - RESIDUAL
   * - 3
     - CLIP
   * - 4
     - TIMEOUT (CONVERGE, or no slave in HOLD)
   * - 5
     - STROBE_LOSS
   * - 6
     - SPACING
   * - 7
     - LINK_LOSS

Registers
---------

APB3 with 32-bit data. Every transfer has one wait state: ``pready_o`` is low in the
first access cycle and high in the second. An unmapped address, a write to a
read-only register, or an access phase that arrives without a setup phase (an
access that straddled a reset) completes with ``pslverr_o`` and has no side effect.
The last case completes in its first access cycle. Reads of write-only fields
return 0. Unused bits read 0 and ignore writes.

.. list-table:: Register map
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (reset value)
   * - 0x00
     - ``HEK_ID``
     - RO
     - 0x4845_4B01
   * - 0x04
     - ``HEK_CTRL``
     - RW
     - [0] ROLE (0 master, 1 slave) (0), [1] EC_FREEZE (0), [2] FFE_FREEZE (0),
       [3] DFE_FREEZE (0), [4] TIMING_FREEZE (0), [10:8] CONV_LATENCY (1),
       [15:12] FFE_MAIN (3)
   * - 0x08
     - ``HEK_TRAIN``
     - RW
     - [0] START (W, reads 0), [1] STOP (W, reads 0), [5:4] RETRIES (3)
   * - 0x0C
     - ``HEK_STATUS``
     - RO
     - [3:0] PHASE, [5:4] RETRIES_LEFT, [10:8] CAUSE, [16] LINK (phase is DATA),
       [17] GATE_EXPIRED (0)
   * - 0x10
     - ``HEK_IRQ_STATUS``
     - W1C
     - [0] LINK_UP, [1] LINK_DOWN, [2] ATTEMPT_FAILED, [3] FAILED, [4] TDR_DONE,
       [5] TX_CODE, [6] STROBE_ERR, [7] COEF_READY (all 0)
   * - 0x14
     - ``HEK_IRQ_ENABLE``
     - RW
     - [7:0] one enable per status bit (0)
   * - 0x18
     - ``HEK_TDR``
     - RO
     - [7:0] LAG (255), [31:12] AMPLITUDE (0)
   * - 0x1C
     - ``HEK_TDR_START``
     - RW
     - [7:0] TDR_START (8)
   * - 0x20
     - ``HEK_QUIET``
     - RW
     - [15:0] QUIET_THR (16), [23:16] QUIET_BLOCKS (8), [31:24] QUIET_TIMEOUT (64)
   * - 0x24
     - ``HEK_RESID``
     - RW
     - [15:0] RESID_THR (64), [19:16] SETTLE_EXP (10), [23:20] CHECK_SHIFT (7)
   * - 0x28
     - ``HEK_CLIP``
     - RW
     - [15:0] CLIP_LIMIT (16)
   * - 0x2C
     - ``HEK_CONVERGE``
     - RW
     - [7:0] CONV_TIMEOUT (48), [11:8] HOLD_EXP (10), [23:16] ACT_MIN (64)
   * - 0x30
     - ``HEK_MSE_THR``
     - RW
     - [15:0] DATA_THR (4096), [31:16] LOSS_THR (16384)
   * - 0x34
     - ``HEK_BACKOFF``
     - RW
     - [15:0] SEED (0xACE1), [18:16] WIDTH (4), [31:24] UNIT (64)
   * - 0x38
     - ``HEK_EC_GEAR``
     - RW
     - [7:0] gear 0 (0xAB), [15:8] gear 1 (0xCC), [23:16] gear 2 (0x0D)
   * - 0x3C
     - ``HEK_FFE_GEAR``
     - RW
     - [7:0] gear 0 (0xA2), [15:8] gear 1 (0xC4), [23:16] gear 2 (0x06)
   * - 0x40
     - ``HEK_DFE_GEAR``
     - RW
     - [7:0] gear 0 (0xA2), [15:8] gear 1 (0xC4), [23:16] gear 2 (0x06)
   * - 0x44
     - ``HEK_TIMING``
     - RW
     - [3:0] KP_SHIFT (3), [11:8] KI_SHIFT (13)
   * - 0x48
     - ``HEK_STEP``
     - WO
     - [0] REQUEST, [1] DIR (0 later, 1 earlier)
   * - 0x4C
     - ``HEK_AGC``
     - RW
     - [5:0] AGC_INIT (16), [15:8] AGC_BLOCKS (64), [25:16] AGC_TARGET (500)
   * - 0x50
     - ``HEK_AGC_DC``
     - RO
     - [5:0] AGC code (0), [31:12] dc
   * - 0x54
     - ``HEK_MSE``
     - RO
     - [19:0] mse
   * - 0x58
     - ``HEK_PN_SEED``
     - RW
     - [14:0] PN_SEED (0x0089), taken at QUIET entry
   * - 0x5C
     - ``HEK_COEF_SEL``
     - RW
     - [7:0] INDEX (0), [9:8] BANK (0 EC, 1 FFE, 2 DFE) (0)
   * - 0x60
     - ``HEK_COEF_DATA``
     - RO
     - [19:0] DATA, [31] VALID
   * - 0x64
     - ``HEK_DC_CFG``
     - RW
     - [3:0] DC_SHIFT (14)
   * - 0x68
     - ``HEK_PEER``
     - RW
     - [9:0] PEER_BLOCKS (548), [15:12] PEER_TIMEOUT (4), [23:16] SLAVE_QUIET (32)
   * - 0x6C
     - ``HEK_DATA_GATE``
     - RW
     - [15:0] GATE_THR (439), [23:16] GATE_WINDOWS (128)
   * - 0x70
     - ``HEK_TAIL``
     - RW
     - [3:0] POLE (5), [8] TAIL_EN (1), [16:12] TAIL_STEP (18)
   * - 0x74
     - ``HEK_TAIL_GAIN``
     - RO
     - [15:0] K0 (0), [31:16] K1 (0)

Every configuration field is live: it applies from the cycle after the write, with
these exceptions. The transitions of a slot start are decided in the phase-1 strobe
cycle before it, with the values in force in that cycle, so a write that completes
in that cycle is first used at the next slot start, the fields sampled at QUIET
entry included. ``CONV_LATENCY``, ``PN_SEED``, ``ROLE``, ``POLE`` and ``TAIL_EN``
are sampled when QUIET is entered and hold for the attempt, because changing them
mid-attempt would misalign the taps or the tail. The EC takes ``EC_FREEZE``, its
gears and ``CHECK_SHIFT`` for an update cycle in the cycle before it, so a write
that completes in slot cycle 7 first governs update cycle 9, and one that completes
in cycle 8 the next slot's updates. The FFE and DFE update driven by err[k] is made
in slot k + 3 and reads ``FFE_FREEZE``, ``DFE_FREEZE`` and its gear there, at a
cycle that is not specified. The tail's LMS takes ``EC_FREEZE`` and ``TAIL_STEP``
once per slot, in slot cycle 3 (see LMS of the tail).

Collisions on one register
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - an event and a W1C clear of the same status bit in one cycle
     - the bit stays set
   * - START and STOP in one write
     - STOP
   * - START or STOP written while an earlier one is pending
     - the later write replaces the pending one, unless it completes in the phase-1
       strobe cycle before the slot start at which the pending one takes effect.
       The pending one then takes effect there and the later one at the next slot
       start (a STOP completing at S - 4 and a START at S - 1, S a slot start, give
       IDLE at S and QUIET at the next slot start)
   * - ``HEK_STEP`` written with REQUEST while a step is pending
     - the later request replaces the pending one, unless the write completes in
       slot cycle 1 or 2 of the slot in which the pending step is issued. The
       pending step then goes out and the new request waits for the next slot
   * - ``HEK_BACKOFF`` written near a slot start
     - ``SEED`` is in the LFSR from the second cycle after the write completes, and
       its first advance is at the first slot start at least three cycles after the
       write. A write that completes in either of the two cycles before a slot start
       therefore loses that slot start's advance
   * - ``HEK_COEF_SEL`` written while a capture is pending
     - VALID clears, the new index is captured, the old one is dropped
   * - a read of ``HEK_COEF_DATA`` in the cycle its capture lands
     - returns the old value with VALID clear, the next read sees the new one

Coefficient readback
~~~~~~~~~~~~~~~~~~~~

Firmware writes ``HEK_COEF_SEL`` and polls ``HEK_COEF_DATA`` until VALID is set. A
write clears VALID. FFE words return f[INDEX][19:0] (INDEX 0 to 15), DFE words
b[INDEX+1] sign-extended to 20 bits (INDEX 0 to 47), and EC words bits 27 to 8 of
tap INDEX (0 to 191). The value is the one the word held at the time of capture,
before any update written in the same cycle. An index beyond the bank's size is
never captured, and neither is BANK 3. ``COEF_READY`` is set when VALID rises.
``HEK_COEF_DATA`` resets to 0 with VALID clear. A read that ends in PSLVERR
returns 0.

An FFE or DFE word requested in CONVERGE or DATA is captured within two slots of the
request, and one requested in another phase within 20 cycles. The exception is a DFE
word requested in the last twelve cycles before the first CONVERGE slot m_c, or in
the first two CONVERGE slots, which is captured by the end of slot m_c + 3. A word
requested around a slave's reload (see Timing recovery) is captured within the
usual two slots and gives the value from before or after the reload, whichever
the word held at capture. When the strobes stop in CONVERGE or DATA, the capture
follows the FAIL that strobe loss brings. An FFE readback before the first CONVERGE slot after reset returns an
unspecified value. The DFE taps are cleared eight cycles after reset, so a DFE
readback before the first CONVERGE returns 0. The EC bank words are cleared in the
first nine cycles after reset, so an EC readback before the first correlation pass
also returns 0, and a request made during the clear is captured after it. The EC
capture bound is given with the echo canceller's TDR scan above.

Interrupt
~~~~~~~~~

``irq_o`` is high while any bit is set in both ``HEK_IRQ_STATUS`` and
``HEK_IRQ_ENABLE``. Every source is a one-cycle event. LINK_UP
is set on entering DATA, LINK_DOWN on link loss or a spacing violation in DATA,
ATTEMPT_FAILED on every failed attempt, FAILED on entering FAIL (strobe loss
included), TDR_DONE at the end of a TDR scan, TX_CODE when the PCS code 2'b10 is
taken, STROBE_ERR on every spacing violation, and COEF_READY when a readback
completes.

Testbench probe points
----------------------

The testbench may read these signals of ``hek_top`` by hierarchical reference. They
carry the named values of this document and exist in the RTL for that reason.

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - meaning
   * - ``phase``
     - ``hek_phase_e``
     - current phase
   * - ``residual``
     - ``hek_resid_t``
     - res[n][p] with a valid pulse, in sample order
   * - ``eq_in``
     - ``hek_rsample_t``
     - r[n][p] of CONVERGE and DATA pairs with a valid pulse
   * - ``ffe_out``
     - ``hek_ffe_out_t``
     - z[m] with a valid pulse
   * - ``slicer``
     - ``hek_slicer_t``
     - q[m], d[m] and err[m] with a valid pulse
   * - ``ec_loaded``
     - ``logic``
     - one-cycle pulse at the end of the load pass
