Loop unit
~~~~~~~~~

The loop unit takes one update item at a time and returns the item with a ``loop_result_t``. It
accepts a request at most once every 16 cycles, and several requests are in flight in its pipeline.
A channel's loop state is read from a state RAM and written back by the same request, and the
scheduler never sends a channel's next item before the composer has finished the previous one, so
there is no hazard between requests. Results leave in request order.

The unit computes, for every item:

* the carrier phase discriminator, four-quadrant for pilots or two-quadrant (Costas) for data,
* the FLL cross-dot discriminator,
* the normalized early-minus-late envelope code discriminator,
* the PLL lock metric (narrowband cos 2φ), the FLL lock indicator and C/N0,
* the false-lock check,
* one step of the carrier filter and the code filter, and the closure sequence.

The unit holds at most eight requests, counting those whose results wait at its output, and
it takes a new request only when the event buffer has room for an event from every request in
flight, so a stalled event stream also holds back requests. The spacing of 16 cycles holds while
``LOCK`` events are off or taken at least once per 16 cycles. Otherwise requests are taken at the
rate at which the event merge takes the unit's events, and the scheduler's bound grows with it
(see "Update scheduler").

All arithmetic is in two's complement integers. ``a >>> n`` is an arithmetic right shift (floor
division by ``2^n``), ``sat32`` and ``sat16`` clamp to the signed 32-bit and 16-bit ranges, and
``wrap32`` keeps the low 32 bits as a signed value. Every rule below is exact, so a reference model
can match each result field bit for bit.

Loop parameters (unit 2)
^^^^^^^^^^^^^^^^^^^^^^^^

The unit reads the bank selected by the item's ``gen`` bit. Gains are unsigned.

.. list-table:: Loop parameters (unit 2)
   :header-rows: 1

   * - Word
     - Name
     - Fields
   * - ``0x00``
     - ``LOOP_CTRL``
     - ``[0]`` Costas (two-quadrant phase discriminator), ``[1]`` PLL enable, ``[2]`` FLL enable,
       ``[3]`` DLL enable, ``[4]`` closure sequence enable, ``[6:5]`` initial closure state
       (0 FLL, 1 FLL-assisted PLL, 2 PLL, 3 acts as 2), ``[7]`` false-lock correction enable,
       ``[11:8]`` lock metric filter shift ``LM_SHIFT``, ``[15:12]`` power filter shift
       ``PW_SHIFT``
   * - ``0x01``
     - ``C1P``
     - carrier first integrator, phase gain
   * - ``0x02``
     - ``C1F``
     - carrier first integrator, frequency gain
   * - ``0x03``
     - ``C2P``
     - carrier second integrator, phase gain
   * - ``0x04``
     - ``C2F``
     - carrier second integrator, frequency gain
   * - ``0x05``
     - ``C3P``
     - carrier proportional phase gain
   * - ``0x06``
     - ``C1C``
     - code integrator gain
   * - ``0x07``
     - ``C2C``
     - code proportional gain
   * - ``0x08``
     - ``CAR_INIT``
     - carrier frequency state at a reload, signed, 2^-42 cycle per sample
   * - ``0x09``
     - ``CODE_INIT``
     - code rate state at a reload, signed, 2^-48 chip per sample
   * - ``0x0A``
     - ``SCALE``
     - ``[15:0]`` ``FLL_GAIN``, 16/T_code in Hz (16,000 for a 1 ms code), ``[31:16]``
       ``EML_GAIN``, (1 − d/2) in units of 2^-15 chip for an early-late spacing of ``d`` chips
   * - ``0x0B``
     - ``FALSE_CFG``
     - ``[15:0]`` ``TWO_T``, twice the coherent interval in 2^-16 s (0 turns the false-lock check
       off), ``[31:16]`` ``FALSE_TOL``, accepted distance from a multiple, in 2^-16 of one step
   * - ``0x0C``
     - ``FALSE_STEP``
     - 1/(2T) in 2^-42 cycle per sample
   * - ``0x0D``
     - ``PLL_LOCK``
     - ``[15:0]`` ``PLL_THR``, signed Q1.14, ``[23:16]`` ``PLL_LOCK_COUNT``, ``[31:24]``
       ``PLL_LOSS_COUNT``
   * - ``0x0E``
     - ``FLL_LOCK``
     - ``[15:0]`` ``FLL_THR``, unsigned, 2^-6 Hz, ``[23:16]`` ``FLL_LOCK_COUNT``, ``[31:24]``
       ``FLL_LOSS_COUNT``
   * - ``0x0F``
     - ``CN0_CFG``
     - ``[15:0]`` ``CN0_OFFSET``, signed, 0.01 dB-Hz, 1000·log10(1/T) for an interval of ``T``
       seconds

Here T_code is the primary code period and T the coherent interval (N·M code periods), both in
seconds. The sample rate ``fs`` is 75 MS/s.

Gains from the loop bandwidth
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The filters are the bilinear-transform structures of "Multi-Constellation GNSS Receiver: Signal
Tracking", section 4.3 (Figure 4.7 for the FLL-assisted PLL) and section 6.1 (equations 6.1 to 6.5).
Natural frequencies and damping constants come from its Table 4.5: ω0 = 4·Bn for first order,
ω0 = Bn/0.53 with a2 = 1.414 for second order, and ω0 = Bn/0.7845 with a3 = 1.1 and b3 = 2.4 for
third order. The host computes the gains, with ``p`` for the PLL, ``f`` for the FLL and ``c`` for
the DLL, and writes them rounded to integers.

.. list-table:: Gain formulas
   :header-rows: 1

   * - Loop
     - ``C1P``
     - ``C1F``
     - ``C2P``
     - ``C2F``
     - ``C3P``
   * - PLL 3 with FLL 2 assist
     - ω0p³T²·Kp
     - ω0f²T²·Kf
     - a3·ω0p²T·Kp
     - a2·ω0f·T·Kf
     - b3·ω0p·Kp
   * - PLL 2 with FLL 1 assist
     - 0
     - 0
     - ω0p²T·Kp
     - ω0f·T·Kf
     - a2·ω0p·Kp
   * - FLL 2 alone
     - 0
     - ω0f²T²·Kf
     - 0
     - a2·ω0f·T·Kf
     - 0
   * - FLL 1 alone
     - 0
     - 0
     - 0
     - ω0f·T·Kf
     - 0

with Kp = 2^42/fs and Kf = 2^52/fs. A pure PLL uses the PLL columns of its row and closure state 2.
The code filter has ``C1C`` = 0 and ``C2C`` = 4·Bn·Kc for first order, and ``C1C`` = ω0²T·Kc and
``C2C`` = a2·ω0·Kc for second order, with Kc = 2^50/fs. Other host values are
``TWO_T`` = round(2T·2^16), ``FALSE_STEP`` = round(2^42/(2T·fs)) and ``CN0_OFFSET`` =
round(1000·log10(1/T)).

Normalization
^^^^^^^^^^^^^

The interval sums are up to 40 bits wide. Before use, a group of sums is shifted so that its largest
magnitude has its leading one at bit 27. For a group of values ``v`` (signed 40-bit):

* ``o`` is the OR over the group of ``v XOR (v >>> 39)`` (a one's-complement magnitude),
* ``s`` = 27 − (index of the leading one of ``o``), or 0 when ``o`` is zero,
* each value becomes ``v << s`` when ``s`` ≥ 0 and ``v >>> −s`` otherwise, kept as signed 32-bit.

Every normalized value is in [−2^28, 2^28). There are four groups, each with its own ``s``:

* group P: prompt I and Q,
* group PN: prompt I and Q and noise I and Q (``s`` is called ``s_pn``),
* group EL: early I and Q and late I and Q,
* group F: ``fll_cross`` and ``fll_dot``.

CORDIC
^^^^^^

The CORDIC works in vectoring mode on a normalized pair ``(x, y)``, with 32-bit ``x``, ``y`` and
angle ``z`` in units of 2^-32 cycle. All additions wrap at 32 bits and cannot overflow in ``x`` and
``y``.

#. If ``x`` < 0, then ``x`` = −x, ``y`` = −y and ``z`` = ``0x80000000``. Otherwise ``z`` = 0.
#. For ``i`` = 0 to 17: if ``y`` ≥ 0, then ``x`` += ``y >>> i``, ``y`` −= ``x >>> i`` (with the
   old ``x``) and ``z`` += ``A[i]``. Otherwise ``x`` −= ``y >>> i``, ``y`` += ``x >>> i`` and
   ``z`` −= ``A[i]``.

The table is ``A[i]`` = round(2^32·atan(2^-i)/(2π)) (``A[0]`` = 2^29). The angle is ``z`` and the
magnitude is the final ``x``, which carries the CORDIC gain of about 1.6468. The gain is never
removed, because every use of a magnitude is a ratio of two magnitudes from the same CORDIC.

Carrier phase discriminator
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The prompt pair of group P goes through the CORDIC (I as ``x``, Q as ``y``), giving ``zp``. With
Costas set, ``zp`` is folded into half a cycle by sign-extending its bit 30:
``zp`` = ``wrap32(zp << 1) >>> 1``. Then ``phase_err`` = bits ``[31:16]`` of
``wrap32(zp + 2^15)``, a signed 16-bit value in 2^-16 cycle. A pure PLL covers ±0.5 cycle and a
Costas loop ±0.25 cycle. Positive means the signal phase leads the replica.

FLL discriminator
^^^^^^^^^^^^^^^^^

The pair of group F goes through the CORDIC with ``fll_dot`` as ``x`` and ``fll_cross`` as ``y``,
giving ``zf``, the carrier phase advance over one code period. Extended integration forms the sums
as cross = Σ (I\ :sub:`k−1`·Q\ :sub:`k` − Q\ :sub:`k−1`·I\ :sub:`k`) and dot =
Σ (I\ :sub:`k−1`·I\ :sub:`k` + Q\ :sub:`k−1`·Q\ :sub:`k`), so a positive value means the signal
is above the replica frequency.

* with Costas set, ``zf`` is folded into half a cycle like the phase, ``zf`` = ``wrap32(zf << 1) >>> 1``,
  so a data-bit edge between the two periods of a pair does not disturb it,
* ``theta`` = bits ``[31:16]`` of ``wrap32(zf + 2^15)``, signed, or 0 when ``fll_cross`` and
  ``fll_dot`` are both zero (an interval with no prompt pair),
* ``freq_err`` = (``theta`` · ``FLL_GAIN`` + 8) >>> 4, in 2^-16 Hz,
* ``ef`` = sat16((``freq_err`` + 512) >>> 10), in 2^-6 Hz, the filter input.

The discriminator is unambiguous over ±1/(2·T_code), ±500 Hz for a 1 ms code, and over
±1/(4·T_code) with Costas set.

Code discriminator
^^^^^^^^^^^^^^^^^^

The early and late pairs of group EL go through the CORDIC, giving magnitudes ``me`` and ``ml``.

* ``a`` = ``me >> 2``, ``b`` = ``ml >> 2``, ``num`` = a − b, ``den`` = a + b,
* ``q`` = floor(\|num\|·2^15 / den), or 0 when ``den`` is 0, so 0 ≤ ``q`` ≤ 2^15,
* ``r`` = (``q`` · ``EML_GAIN`` + 2^15) >> 16,
* ``code_err`` = min(``r``, 32767), negated when ``num`` < 0, in 2^-14 chip.

``q`` is the normalized early-minus-late envelope (\|E\| − \|L\|)/(\|E\| + \|L\|) of "Multi-Constellation
GNSS Receiver: Signal Tracking", section 4.2.1. A positive ``code_err`` means the replica is late, so
the code rate goes up. The divider is a restoring divider with one quotient bit per stage, and its
result equals the floor above exactly.

PLL lock detector
^^^^^^^^^^^^^^^^^

From the group P prompt pair (``pi``, ``pq``):

* ``i16`` = ``pi >>> 14``, ``q16`` = ``pq >>> 14``, ``ii`` = i16², ``qq`` = q16²,
* ``num`` = ii − qq, ``den`` = ii + qq,
* ``q`` = floor(\|num\|·2^14 / den), or 0 when ``den`` is 0,
* ``lm`` = ``q``, negated when ``num`` < 0, the narrowband cos 2φ in Q1.14,
* ``LMF`` = ``LMF`` + ((``lm`` − ``LMF``) >>> ``LM_SHIFT``), the filtered metric, reported as
  ``lock_metric``.

The PLL is in lock while ``LMF`` > ``PLL_THR`` (signed compare), with the counter rule below.

FLL lock detector
^^^^^^^^^^^^^^^^^

The FLL condition is \|``ef``\| ≤ ``FLL_THR``, with the counter rule below. An update whose
``fll_cross`` and ``fll_dot`` are both zero (an interval with no prompt pair, as after a start, a
flip or a dropped dump) leaves the FLL lock bit and its counter unchanged.

Lock counters
^^^^^^^^^^^^^

Each detector has a lock bit and an 8-bit counter ``c``. While the lock bit is clear, an update that
meets the condition sets ``c`` = min(c + 1, 255), and if ``c`` then reaches the lock count, the bit is
set and ``c`` is cleared. An update that does not meet the condition clears ``c``. While the bit is
set, the same applies with the condition negated and the loss count. A count of 0 or 1 acts on the
first update.

Closure sequence
^^^^^^^^^^^^^^^^

With the closure sequence enabled, the closure state moves at most one step per update, using the
lock bits of this update:

* FLL goes to FLL-assisted PLL when the FLL is in lock,
* FLL-assisted PLL goes to PLL when the PLL is in lock, and otherwise back to FLL when the FLL is out
  of lock,
* PLL goes back to FLL-assisted PLL when the PLL is out of lock.

With the sequence disabled, the state is the initial closure state of ``LOOP_CTRL``. The filters of an
update use the closure state from before the update, and the result reports the new state.

C/N0
^^^^

The estimator is the ratio of the prompt and noise-correlator powers,
C/N0 = (Pp − Pn) / (Pn·T), with Pp and Pn averaged by a first-order filter. From group PN:

* ``pi``, ``pq``, ``ni``, ``nq`` are the normalized values ``>>> 13``,
* ``pp`` = pi² + pq², ``pn`` = ni² + nq² (unsigned 32-bit).

The filtered powers ``SP`` and ``SN`` (unsigned 32-bit) are kept with the shift ``SE`` of their
scale. A filter state is never shifted up to meet a weaker sample, because that could overflow. At
each update, with ``d`` = ``s_pn`` − ``SE``:

* for ``d`` ≥ 0, ``pp`` and ``pn`` are shifted right by 2·``d`` (0 when 2·``d`` ≥ 32) and ``SE`` stays,
* for ``d`` < 0, ``SP`` and ``SN`` are shifted right by −2·``d`` (0 when −2·``d`` ≥ 32) and ``SE`` =
  ``s_pn``.

Then ``S`` = ``S`` + ((``p`` − ``S``) >>> ``PW_SHIFT``) with a 33-bit signed difference, for
``SP`` with ``pp`` and ``SN`` with ``pn``. After a reload the first update sets ``SP`` = ``pp``,
``SN`` = ``pn`` and ``SE`` = ``s_pn`` instead. Last, when bits ``[31:29]`` of both ``SP`` and ``SN``
are zero and ``SE`` < 27, both are shifted left by 2 and ``SE`` grows by one, so the states regain
precision after a fade.

The logarithm ``L(x)`` of an unsigned 32-bit ``x`` > 0, in units of 2^-10, is ``1024·m`` +
``LOG2T[f]``, where ``m`` is the index of the leading one and ``f`` is the six bits below it
(bits ``[30:25]`` of ``x << (31 − m)``). ``LOG2T[f]`` = round(1024·log2(1 + f/64)) for ``f`` = 0 to 63.

* If ``SP`` ≤ ``SN``, ``cn0`` = 0.
* Otherwise, if ``SN`` = 0, ``cn0`` = 65,535.
* Otherwise ``dl`` = L(SP − SN) − L(SN), ``cn0`` = ((``dl`` · 19,266 + 2^15) >>> 16) +
  ``CN0_OFFSET``, clamped to [0, 65,535], in 0.01 dB-Hz.

The constant 19,266 is round(2^16·100·10·log10(2)/1024).

False-lock detector
^^^^^^^^^^^^^^^^^^^

A Costas or PLL loop can settle with its replica offset from the signal by a multiple of 1/(2T).
The FLL discriminator sees that offset, because it is unambiguous over ±1/(2·T_code). With
``kp`` = ``ef``·``TWO_T``:

* ``j`` = (``kp`` + 2^21) >>> 22, the nearest multiple, and ``e`` = ``kp`` − ``j``·2^22,
* the check fires when ``j`` ≠ 0, \|``j``\| ≤ 127 and \|``e``\| ≤ ``FALSE_TOL``·64,
* ``false_k`` = −``j`` when it fires and 0 otherwise, the replica offset in units of 1/(2T),
* ``false_atten`` = ``ATT[|false_k|]`` when it fires and 0 otherwise.

``ATT`` is the loss 10·log10(sin²(πδfT)/(πδfT)²) of "Weak Signal Carrier Tracking Using Extended
Coherent Integration with an Ultra-Tight GNSS/IMU Receiver" (section "Extending Coherent Integration
Time") at δf = k/(2T), in 0.01 dB as a positive number: ``ATT[k]`` = round(2000·log10(kπ/2)) for odd
``k`` and 65,535 for even ``k``, where the sinc has a null. A 25 Hz offset with T = 20 ms gives
``k`` = 1 and 392 (3.92 dB).

With the correction enabled, the carrier filter adds ``kc`` = sat32(−``false_k``·``FALSE_STEP``) to
its frequency state and its output in the same update, which moves the replica by −k/(2T).

Carrier filter
^^^^^^^^^^^^^^

The carrier filter has two 32-bit states, ``ACC1`` and ``ACC2``, both in 2^-42 cycle per sample.
``ACC2`` is the frequency. Its inputs are ``ep`` = ``phase_err`` and ``ef``, each forced to 0 when its
loop is disabled in ``LOOP_CTRL``, ``ep`` also in closure state FLL and ``ef`` also in closure state
PLL. With mul(e, c) = (e·c + 2^15) >>> 16 for a 16-bit ``e`` and an unsigned gain ``c``:

#. ``inc1`` = sat32(mul(ep, C1P) + mul(ef, C1F))
#. ``v1`` = sat32(ACC1 + (inc1 >>> 1)), ``ACC1`` = sat32(ACC1 + inc1)
#. ``inc2`` = sat32(v1 + sat32(mul(ep, C2P) + mul(ef, C2F)))
#. ``out`` = sat32(sat32(ACC2 + (inc2 >>> 1)) + mul(ep, C3P)), ``ACC2`` = sat32(ACC2 + inc2)
#. with a false-lock correction, ``ACC2`` = sat32(ACC2 + kc) and ``out`` = sat32(out + kc)
#. ``car_corr`` = (``out`` + 512) >>> 10, in 2^-32 cycle per sample.

Step 2 and the ``inc2 >>> 1`` of step 4 are the averages (acc[k] + acc[k−1])/2 of the bilinear
integrators. Zero gains in ``C1P`` and ``C1F`` leave ``ACC1`` at zero and give the lower orders.

Code filter
^^^^^^^^^^^

The code filter has one state ``ACCC`` in 2^-48 chip per sample, and its input ``ec`` is
``code_err``, or 0 when the DLL is disabled:

#. ``t1`` = mul(ec, C1C), ``out`` = sat32(sat32(ACCC + (t1 >>> 1)) + mul(ec, C2C)),
   ``ACCC`` = sat32(ACCC + t1)
#. ``code_corr`` = (``out`` + 2^15) >>> 16, in 2^-32 chip per sample.

In Kalman mode the code filter is held at zero: ``ec`` is 0 and ``ACCC`` is 0 before the step,
whatever the reload, so ``ACCC`` stays 0 and ``code_corr`` is 0. Without this the DLL would
integrate its open-loop error while the composer ignores it, and step the code rate when the
channel leaves Kalman mode. The unit takes the mode from filter ``CTRL[0]`` of the item's bank
(its ``gen`` bit), of which it keeps its own copy for every channel and bank, written by the
parameter writes of unit 4 and cleared by reset like the scheduler's. The carrier filter, the
discriminators, the lock detectors and C/N0 run as in scalar mode.

Reload and generations
^^^^^^^^^^^^^^^^^^^^^^

The unit keeps the generation bit of each channel's last item. A channel's state is reloaded before
the item is processed when the item has the ``start`` flag, when the channel has had no item since
reset, or when the commit that made the item's generation set reload loop (bit ``2c + g`` of
``i_reload_loop`` for channel ``c`` and generation ``g``) and the item's generation differs from the
kept one. A reload sets ``ACC1`` = 0, ``ACC2`` = ``CAR_INIT``, ``ACCC`` = ``CODE_INIT``, ``LMF`` = 0,
both lock bits and counters to 0, the closure state to the initial state, and restarts the power
filter. Without a reload, a new generation carries the state over and uses its new bank.

The composer captures the lane's words at a start and adds ``car_corr`` and ``code_corr`` on top
of them, so ``CAR_INIT`` and ``CODE_INIT`` are offsets from the captured words. For a start from an
acquisition result, whose Doppler is already in the lane's ``CAR_FREQ``, both are zero.

Result and events
^^^^^^^^^^^^^^^^^

``lock_changed`` is set when the closure state or a lock bit differs from its value at the start of
the update (after any reload). Then, if ``LOOP_EVENTS`` is enabled, the unit sends a ``LOCK`` event
with the argument of the interface specification, the item's epoch time, ``data0`` = ``cn0`` in
``[15:0]`` and ``lock_metric`` in ``[31:16]``, and ``data1`` = ``freq_err``.
