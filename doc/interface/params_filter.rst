Channel filter
~~~~~~~~~~~~~~

A channel whose active bank has ``CTRL[0]`` set runs in Kalman mode. Its update items go through
the loop unit as before, then through the Kalman engine, and then to the composer. The loop unit
still reports discriminators, lock, C/N0 and false lock, but in Kalman mode the composer takes the
carrier correction from the filter and ignores the loop's carrier and code outputs. Epoch items
never enter the engine.

The filter is the channel filter of *Weak Signal Carrier Tracking Using Extended Coherent
Integration with an Ultra-Tight GNSS/IMU Receiver*, section "Channel Filter Model", with the
state in cycles rather than radians. The engine computes in IEEE 754 binary32. The float64
reference model follows the steps below with exact ``sin``, ``cos`` and ``sinc``. The engine
approximates them, each computed in binary32, with at most these absolute errors over their input
ranges:

.. list-table:: Approximations of the engine
   :header-rows: 1

   * - Function
     - Input range
     - Largest error
   * - ``sin 2πφ̄``
     - ``|φ̄| < 2^23``
     - 7.3e-7
   * - ``cos 2πφ̄``
     - ``|φ̄| < 2^23``
     - 3.8e-7
   * - ``s = sin(y)/y``
     - ``|y| ≤ π``, a larger ``|y|`` is clamped to π
     - 2.3e-7
   * - ``ds/dy``
     - ``|y| ≤ π``
     - 5.9e-7

The requirements bound the difference between the model and the engine over 1,000 updates at
1e-3 cycle of phase and 0.01 Hz of frequency.

.. list-table:: Filter parameters (unit 4)
   :header-rows: 1

   * - Word
     - Name
     - Format
     - Meaning
   * - ``0x00``
     - ``CTRL``
     - bits
     - ``[0]`` Kalman mode
   * - ``0x01``
     - ``SHAPE``
     - integer
     - correlation shape, 0 for BPSK, any other value for BOC(1,1)
   * - ``0x02``
     - ``ISO_COUNT``
     - integer
     - consecutive failed items that isolate the channel, 0 never isolates, at most 255
   * - ``0x03``
     - ``DATA``
     - integer
     - not 0 on a data channel, whose sums are wiped by the sign of the prompt in-phase sum
   * - ``0x04``
     - ``TS``
     - binary32
     - sample period, s (1/75e6)
   * - ``0x05``
     - ``CAR_FREQ``
     - binary32
     - carrier frequency ``fc``, Hz (1575.42e6 on L1)
   * - ``0x06``
     - ``BETA``
     - binary32
     - code chips per carrier cycle ``β`` (1/1540 for GPS L1 C/A)
   * - ``0x07``
     - ``H0``
     - binary32
     - oscillator ``h0``, s
   * - ``0x08``
     - ``HM2``
     - binary32
     - oscillator ``h-2``, 1/s
   * - ``0x09``
     - ``Q_RATE``
     - binary32
     - frequency-rate spectral density ``qa``, Hz²/s³ (the IMU density divided by the
       wavelength, squared)
   * - ``0x0A``
     - ``Q_AMP``
     - binary32
     - amplitude spectral density ``qA``, per s
   * - ``0x0B``
     - ``Q_CODE``
     - binary32
     - code spectral density ``qτ``, chip²/s
   * - ``0x0C``
     - ``R20``
     - binary32
     - variance of one normalized sum at a 20 ms interval
   * - ``0x0D``
     - ``GATE``
     - binary32
     - innovation gate ``γ``, compared with ``ν²/S``
   * - ``0x0E``
     - ``E_OFFSET``
     - binary32
     - early tap offset, chips, signed as the lane's tap offset
   * - ``0x0F``
     - ``L_OFFSET``
     - binary32
     - late tap offset, chips
   * - ``0x10``
     - ``A_INIT``
     - binary32
     - amplitude at a filter start
   * - ``0x11`` to ``0x15``
     - ``P0_A`` to ``P0_RATE``
     - binary32
     - initial variances of the five states

Words ``0x16`` to ``0x1F`` are reserved. The host writes every word of the bank before a commit
that uses it, as for every unit. Every binary32 word must be finite. The context store rejects a
COMMIT to a bank in Kalman mode with ``NONFINITE`` when one of words ``0x04`` to ``0x15`` holds an
infinity or a NaN (see "Bank checks" with the context store's registers).

State and units
^^^^^^^^^^^^^^^

The state is ``x = [A, τ, φ, f, a]``: amplitude in normalized-sum units, code error in chips,
carrier phase error in cycles, frequency error in Hz and frequency-rate error in Hz/s. Every error
is the true value minus the NCO's. The covariance ``P`` is symmetric and only its upper triangle
is kept. Each channel also keeps the corrections that the NCO has still to take (``Δφq`` in
cycles and ``Δfq`` in Hz), the count of consecutive failed scalar updates and an isolation bit.
``Δφq`` is the last update's phase step, and ``Δfq`` its frequency step plus every earlier one
that no load has taken yet.

The filter starts from its bank (``x = [A_INIT, 0, 0, 0, 0]``, ``P`` diagonal from ``P0_*``,
``Δφq = Δfq = 0``, count 0, not isolated) at an item that starts the channel, at the first
item the engine sees for the channel after reset, at an item whose generation differs from that
of the channel's previous item in the engine when the commit that made the item's generation set
reload filter, and at the first Kalman item after a ``RESTART`` command or a scalar update item of
the channel. Otherwise it continues from the stored state.

The engine sees only Kalman items. The update scheduler sends it a notice for every scalar update
item that it passes to the composer, and the engine marks the channel exactly as it does for a
``RESTART``. A filter therefore never resumes across a scalar stint, even when the stint used a
single bank and the Kalman items on either side of it have the same generation. A ``RESTART`` or
a notice that arrives while the channel's item is in the engine applies to the next item, and a
``RESTART`` and a notice in the same cycle both take effect, for one channel or for two.

Update
^^^^^^

Each update item runs these steps in order. ``n`` is the item's sample count and ``K`` its code
periods. ``T = n·TS`` and ``R = R20·0.02/T``.

#. *Inputs.* The six interval sums E I, E Q, P I, P Q, L I and L Q are converted to binary32
   (round to nearest even) and divided by ``n``, giving ``z``. On a data channel every ``z`` is
   negated when the prompt in-phase sum is negative.
#. *Prediction.* With ``Φ`` the transition over ``T`` (``τ += β·f·T + β·a·T²/2``,
   ``φ += f·T + a·T²/2``, ``f += a·T``, all from the old values), ``x ← Φ·x`` and
   ``P ← Φ·P·Φᵀ + Q``. With ``qb = fc²·H0/2`` and ``qd = 2π²·fc²·HM2``, ``Q`` has
   ``Qφφ = qb·T + qd·T³/3 + qa·T⁵/20``, ``Qφf = qd·T²/2 + qa·T⁴/8``, ``Qφa = qa·T³/6``,
   ``Qff = qd·T + qa·T³/3``, ``Qfa = qa·T²/2``, ``Qaa = qa·T``, ``Qττ = β²·Qφφ + qτ·T``,
   ``Qτφ = β·Qφφ``, ``Qτf = β·Qφf``, ``Qτa = β·Qφa``, ``QAA = qA·T`` and zero elsewhere.
#. *Corrections applied in the interval.* The predicted state then loses the corrections that the
   NCO took since the last update, a phase correction ``Δφs`` and a frequency correction ``Δfs``,
   both at the reported load, ``d = load_age·T/K`` before the interval end:
   ``φ ← φ − Δφs − Δfs·d``, ``f ← f − Δfs`` and ``τ ← τ − β·Δfs·d``. They follow from the item's
   load report (thread input words 9 to 11):

   .. list-table::
      :header-rows: 1

      * - ``set_loaded``
        - ``step_loaded``
        - ``Δφs``
        - ``Δfs``
        - ``Δfc``
      * - 1
        - 1
        - ``Δφq``
        - ``Δfq``
        - 0
      * - 1
        - 0
        - 0
        - ``Δfq``
        - 0
      * - 0
        - 0
        - 0
        - 0
        - ``Δfq``

   Every set carries the composer's whole sum of filter frequency steps, and every set that the
   lane loads in this interval was composed from an item at or after the last update item. So the
   first load of the interval gives the NCO all of ``Δfq``, and later loads of the interval give
   it nothing more. Only the set composed from the last update item carries ``Δφq``, and the lane
   loads that set only at the interval's first epoch, which ``step_loaded`` reports. A phase step
   that missed that epoch is lost. A frequency step that no load of the interval took stays
   pending as ``Δfc``, and step 7 adds it to the next correction.

   ``T/K`` is the code period, so ``d`` is the time that the NCO ran with ``Δfs`` exactly, and the
   state loses what the NCO took even when dumps were dropped. A dropped dump takes its period out
   of the item's ``T`` and ``K``, so ``d`` can exceed ``T``, and the prediction over ``T`` misses
   the dropped period. When an ``interval_end`` dump was dropped, extended integration never closes
   that interval and gives no item for it. The lane then keeps the report (see "Load report"), so
   the next item names the load of the lost interval, with a ``load_age`` that counts back into
   it, and its corrections are still those that the NCO took. The lost interval's own motion of
   the error is missed, as for any dropped period. ``load_age`` is clamped at 511, beyond which
   ``d`` falls short. An update item that the scheduler merges into a held item gives no update
   either, and the scheduler folds its report into the channel's next update item in the same
   way (see "Update scheduler"), so those corrections are also the ones that the NCO took.

   The measurement model of step 4 takes the load at ``tf = max(0, T − d)`` after the interval's
   start, because the sums of a load before the item's first period already hold the whole
   correction. After a dropped dump between the load and the interval end, ``tf`` is the load's
   time only approximately, since the dropped period is not in ``T``.

   After a start ``Δφq`` and ``Δfq`` are 0, so all three corrections are 0. The first item of a
   new generation that keeps the filter has ``step_loaded`` clear, because a flip clears the
   lane's pending update, and the frequency steps of the old generation reach the NCO with the
   first set loaded in the new one. The code term assumes that the code NCO follows the carrier
   correction (composer ``CTRL[0]`` set), which the host sets in Kalman mode. The result is the
   predicted state ``x⁻``.
#. *Measurement model at* ``x⁻``. The average phase and frequency errors over the interval include
   the corrections made inside it:
   ``φ̄ = φ − f·T/2 + a·T²/6 + (Δφs − Δfs·tf/2)·tf/T`` and ``f̄ = f − a·T/2 + Δfs·tf/T``.
   ``Δφs``, ``Δfs`` and ``tf`` are those of step 3.
   With ``y = π·f̄·T``, ``s = sin(y)/y`` (1 at ``y = 0``), ``c = cos 2πφ̄`` and ``d = sin 2πφ̄``,
   the predicted sums of tap ``k`` (offset ``Δk`` of 0 for P, ``E_OFFSET`` or ``L_OFFSET``) are
   ``hI = A·r·s·c`` and ``hQ = A·r·s·d`` with ``r = R(τ − Δk)``. ``R`` is ``max(0, 1 − |u|)``
   for BPSK. For BOC(1,1) it is ``1 − 3|u|`` for ``|u| ≤ 1/2``, ``|u| − 1`` for
   ``1/2 < |u| < 1`` and 0 beyond. The rows ``H`` are the exact derivatives of ``hI`` and ``hQ``
   with respect to ``[A, τ, φ, f, a]``, where ``R'`` is the slope of the segment that holds
   ``u``, 0 at ``u = 0`` and for ``|u| ≥ 1``. A corner between two segments belongs to the
   segment nearer to 0.
#. *Scalar updates* in the order E I, E Q, P I, P Q, L I, L Q, each with its ``z``, ``h`` and
   ``H`` from step 4. With ``x`` the current state:
   ``ν = z − h − H·(x − x⁻)``, ``p = P·Hᵀ``, ``S = H·p + R``. The update passes when
   ``ν² ≤ γ·S``, which is false when any of them is NaN. A passing update sets ``x ← x + p·ν/S``
   and ``P ← P − p·pᵀ/S`` and raises each diagonal element below 2^-126 to 2^-126. A failing
   update changes neither and sets its bit in the failure mask. They keep their bits, not only
   their values, so an item whose six updates all fail returns ``x⁻`` and ``P⁻`` word for word,
   with the sign of every zero and the payload of every NaN. ``A`` and ``a`` pass the prediction
   unchanged, so an ``A_INIT`` of −0.0 or a signaling NaN then stays in ``A``. The item fails
   when any of its six scalar updates fails. A failing item adds one to the failure count
   (saturating at 255), and a passing item clears it. Items, not scalar updates, are counted,
   because on a lost signal the quadrature updates pass about as often as they fail, and a count
   of scalar updates would never grow.
#. *Isolation.* When ``ISO_COUNT`` is not zero and the failure count is at least ``ISO_COUNT``,
   the channel is isolated. That update stores its state as usual, with the isolation bit set and zero
   corrections. An update of a channel that is already isolated stores nothing, so the filter is
   frozen, and its result holds the stored state, zero corrections and the failure mask computed
   from the frozen state by steps 1 to 5. The channel stays isolated until the filter starts from
   its bank again.
#. *Correction.* With ``t1 = T/K``, the phase error predicted at the load epoch is
   ``Δφ = φ + f·t1 + a·t1²/2`` and the frequency error ``Δf = f + a·t1``. The phase step is the
   binary32 product ``Δφ·2^32`` rounded to the nearest integer (ties to even) and saturated to
   32 bits. The frequency step is ``(Δf − Δfc)·TS·2^48`` rounded and saturated in the same way, in
   units of 2^-48 cycle per sample, so that the carried step and this one together move the NCO by
   ``Δf``. Both products are binary32, so each step has at most 24 significant bits. ``Δφq`` and
   ``Δfq`` are the corrections that the next load epoch applies, ``phase_step·2^-32`` and
   ``freq_step·2^-48/TS + Δfc``. They are kept for the next update. An isolated
   channel's steps, ``Δφq`` and ``Δfq`` are 0.

The float64 reference model forms its own steps by the same rule, with float64 products. The
engine's steps may differ from the model's by what the approximation errors above cause, plus four
units in the last place of the binary32 product and one unit of rounding. The test
``kf_filter_steps`` takes the first part from twins of the model, each with one approximation
biased by its stated error one way or the other, and adds the largest change of a step over the
two twins of each approximation.

Result and records
^^^^^^^^^^^^^^^^^^

The result of an update is the state after step 5 (or the frozen state), the failure mask, the
failure count, the isolation bit and the two steps. An update that isolates the channel writes an
``ISOLATED`` event (code ``0x06``, argument the failure count, time the item's epoch time).

In Kalman mode the tracking record carries the filter result in words 26 to 31. Outside Kalman
mode these words are zero.

.. list-table:: Tracking record, filter words
   :header-rows: 1

   * - Word
     - Content
   * - 26 to 30
     - ``A``, ``τ``, ``φ``, ``f``, ``a`` after the update, binary32
   * - 31
     - ``[5:0]`` failure mask, E I in bit 0, ``[6]`` isolated, ``[7]`` Kalman mode, ``[15:8]``
       failure count, ``[31:16]`` zero

Word 21 then holds the filter's frequency step (2^-48 cycle per sample) in place of the loop's
carrier correction, and word 25 holds the phase step of set A.

.. list-table:: Kalman engine registers (window ``0xA000``)
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x000``
     - ``UPDATES``
     - RC
     - 0
     - updates completed
   * - ``0x004``
     - ``FAILS``
     - RC
     - 0
     - failed scalar updates
   * - ``0x008``
     - ``ISOLATIONS``
     - RC
     - 0
     - channels isolated
   * - ``0x00C``
     - ``DIAG_CHANNEL``
     - RW
     - 0
     - ``[6:0]`` channel whose covariance diagonal is captured
   * - ``0x010`` to ``0x020``
     - ``DIAG_A`` to ``DIAG_RATE``
     - RO
     - 0
     - covariance diagonal after the latest completed update of ``DIAG_CHANNEL``, binary32.
       A write of ``DIAG_CHANNEL`` leaves them unchanged, so they keep the diagonal of the channel
       captured before (zero after reset) until an update of the new channel completes. A capture
       in the cycle of the write still compares with the old channel.
   * - ``0x024``
     - ``FP_FLAGS``
     - W1C
     - 0
     - ``[0]`` invalid operation, ``[1]`` division by zero, ``[2]`` overflow, ``[3]`` underflow,
       sticky over every update
   * - ``0x028``
     - ``MAX_LATENCY``
     - RC
     - 0
     - most cycles from an item's acceptance by the engine to its result

Counters are 32 bits wide and saturate.

Engine timing
^^^^^^^^^^^^^

The engine runs 16 updates at once, one per hardware thread, and takes an item whenever a thread
is free. Every update costs the same number of cycles, ``16·L + 32``, where ``L`` is the length of
the microprogram in issue slots (at most 2,048), so results leave in the order the items came in.
With at most ``N`` channels in Kalman mode, an item accepted by the engine gives its result after
at most ``⌈N/16⌉·(16·L + 32)`` cycles while the composer takes results without delay. The filter
program takes ``L`` = 1,052 slots, so an update costs 16,864 cycles, and with 128 channels in
Kalman mode a result comes at most 134,912 cycles after its item. The microprogram is described
in ``doc/kalman.rst``.
