Channel context store
~~~~~~~~~~~~~~~~~~~~~

The context store keeps, for each channel, the generation bit, the running state, the staging
state, the reload flags of the commit that made each generation and those of the latest accepted
commit, in flops. It answers every decoder request in
the next cycle, sends accepted commits to the correlator array and turns completions from the
composer into events. It also follows every parameter write to keep, for each bank, the data flag
(``INTEG_CTRL[0]``) and whether ``M`` (``FRAME[7:5]``) is above 1, which ``CTX_STATUS`` reports.

Requests are handled as follows:

* A CFG_WRITE is accepted when the staging is free. The response names the inactive bank, which
  the decoder then writes.
* A COMMIT to busy staging, or to a channel whose two event places are both taken, is rejected
  with ``BUSY``.
* A COMMIT with enable set is then checked against its banks, as described under "Bank checks"
  below, and rejected with ``INCOMPLETE``, ``SHORT_CODE``, ``MODE`` or ``NONFINITE``.
* A COMMIT with enable clear to a stopped channel is accepted and completes at once. Its
  ``STOP_DONE`` event carries time 0, because the store has no receiver time.
* Every other COMMIT is accepted, makes the staging busy and is passed to the array in the next
  cycle. The response names the bank being committed.

The hand-over unit makes two more requests. A reservation names a source and a target and is
answered in the next cycle with the checks ``HO_SOURCE`` and ``HO_TARGET`` of "L5 hand-over",
including the band checks, which use the band bits ``CODE[22]`` of the bank shadow.
``HO_TARGET`` also refuses a target whose inactive bank holds a memory code or would fail
``INCOMPLETE``, ``MODE`` or ``NONFINITE``. An accepted reservation makes the target's staging
busy with a pending start and passes a start to the array, as a COMMIT does, and it is not counted
in ``CTX_COMMITS``. A target whose two event places are both taken is refused with ``BUSY``, after
the checks ``HO_SOURCE`` and ``HO_TARGET``. A release clears the target's staging and pending start
and leaves its generation bit and running state alone. It writes no event and gives back the
target's place.

A completion releases the staging, toggles the generation bit, and sets the running state (start
and reconfiguration) or clears it (stop). Its event carries the epoch time of the completing item.
A stop therefore toggles the generation bit like every flip, and the next start toggles it again.

When a request and a completion or release for the same channel arrive in one cycle, the
completion or release takes effect first. A CFG_WRITE or COMMIT in the cycle its channel completes is therefore accepted.

Bank checks
^^^^^^^^^^^

The store keeps a shadow of each channel's two banks, built from the parameter writes it sees. An
entry holds the words written since reset and a few fields: code length, source and band from
lane ``CODE``, ``N`` and ``M`` from lane ``FRAME``, the data flag
``INTEG_CTRL[0]``, Costas ``LOOP_CTRL[0]``, carrier-aided code composer ``CTRL[0]`` and Kalman
mode filter ``CTRL[0]``. A field whose word was never written reads as 0. The shadow is cleared
by reset only, so a word written once counts as written for every later commit of that bank.

A COMMIT with enable set (a start or a reconfiguration) is checked against the inactive bank,
which it is about to activate, and for a running channel also against the active bank. The
checks are made in this order, after the staging check:

.. list-table::
   :header-rows: 1

   * - Reason
     - Condition
   * - ``INCOMPLETE``
     - a required word of the inactive bank was never written since reset. Every mode requires
       lane words ``0x00`` to ``0x0C``, extended-integration words ``0x00`` to ``0x04``, loop words
       ``0x00`` to ``0x0F`` and composer words ``0x00`` to ``0x08``. Kalman mode (filter
       ``CTRL[0]`` written as 1) also requires filter words ``0x00`` to ``0x15``. Because
       CFG_WRITE refuses a code length of 0, a bank whose code length is 0 is a bank whose
       ``CODE`` word was never written.
   * - ``SHORT_CODE``
     - the channel is running, and either the active or the inactive bank has a code length below
       8 chips, or the inactive bank holds a memory code (lane ``CODE[20]`` set) while the active
       bank's code length is below 22 chips
   * - ``MODE``
     - in the inactive bank, the data flag is set with ``N`` = 1 and ``M`` above 1, or the data
       flag is set with ``N`` = 1 and Costas clear, or Kalman mode is set with carrier-aided code
       clear. For a running channel, also when the active or the inactive bank is in Kalman mode
       and the COMMIT sets reload NCO or reload loop with reload filter clear, and when the
       inactive bank is in Kalman mode, the active bank is not, and the COMMIT has reload filter
       clear or sets reload loop with reload NCO clear
   * - ``NONFINITE``
     - the inactive bank is in Kalman mode and one of its binary32 filter words ``0x04`` to
       ``0x15`` holds an infinity or a NaN (bits ``[30:23]`` all ones), whatever its sign, or
       one of ``TS`` (``0x04``), ``R20`` (``0x0C``) and ``P0_A`` to ``P0_RATE`` (``0x11`` to
       ``0x15``) is not a positive normal number (sign bit set, or bits ``[30:23]`` all zeros)

Composer word ``0x08`` counts as written after a write of the lane's ``CAR_RATE`` to the same
bank, which writes that word too (``CAR_RATE`` in ``doc/interface/params_composer.rst``). Composer
words ``0x09`` to ``0x0B`` are used only by aiding and are not required. A COMMIT with
enable clear is not checked against its banks, because a stop keeps the old code and a stopped
channel reads no bank.

The limits of ``SHORT_CODE`` come from the code source. A flip switches the code only when the
old code is at least eight chips long, because the lookahead has already crossed the period end
at the deciding epoch. A flip to a memory code needs the new code's first words fetched before the
flip, which takes 22 chips of the old code whatever the memory code number, the same number
included (see "Limits" in ``doc/lane.rst``).

The Kalman engine forms the correlation shape as ``b·|u| + c``, with ``b`` of 0 beyond
``|u| = 1``, so an infinite ``E_OFFSET`` or ``L_OFFSET`` gives ``0·∞``, a NaN, in the predicted
sums, and a NaN or an infinity in another binary32 word spreads into the state or the
covariance. The engine divides by ``TS``, so a zero ``TS`` gives a NaN frequency correction
(``0/0``) that is stored and reaches the state at the next item, and a subnormal one an infinite
quotient. ``R20`` sets the measurement variance ``R = R20·0.02/T`` and must be positive for the
gain. A filter start takes its diagonal from ``P0_*``, and the requirements keep that diagonal
positive. These words are therefore refused when zero, subnormal or negative.

``NONFINITE`` does not bound the size of a finite word, so a finite bank can still overflow in
the engine. These cases were found by reasoning and are not tested:

* ``H0``, ``HM2``, ``Q_RATE`` or ``CAR_FREQ`` large enough that ``qb = fc²·H0/2``,
  ``qd = 2π²·fc²·HM2`` or a ``Q`` term passes the binary32 range (``H0`` of 1e30 at L1 gives
  ``qb`` near 1.2e48, an infinity), after which ``P`` holds infinities and NaNs.
* ``TS`` or ``R20`` so small or so large that ``T = n·TS``, ``R = R20·0.02/T`` or a quotient
  by them leaves the range, and ``P0_*`` near the top of the range, whose products in the
  prediction overflow.
* Negative ``H0``, ``HM2``, ``Q_RATE``, ``Q_AMP`` or ``Q_CODE``, which make ``Q`` indefinite, so
  ``P`` can lose its positive diagonal over several updates.

The host must keep these words within their physical ranges. Each word is judged by its latest
write, so a bank becomes acceptable again once the word is rewritten with a value in range. The
check does not look at the active bank, because the host cannot write it and it passed the check
when it was committed.

The Kalman reload case of ``MODE`` is there because the composer captures at such a flip and sets
its sum of filter frequency steps to 0. The frequency step of the discarded set then never
reaches the NCO while the filter subtracts or carries it, and with reload NCO the NCO also jumps
to the bank's frequency.

The two cases of a flip into Kalman mode from scalar mode have other reasons:

* The engine sees no scalar item, so without reload filter the filter would continue from the
  state of the channel's last Kalman stint, with its old ``x``, a converged ``P`` and a frequency
  correction that the NCO took long before.
* A flip with reload loop captures. Without reload NCO the lane loads the old generation's set at
  the flip, so the captured code rate holds the DLL's last correction, and in Kalman mode no loop
  takes it out again (see "Code rate in Kalman mode" of the composer). With reload NCO the code
  rate comes from the bank. A host that wants the rates to continue sets reload filter alone, and
  the composer then drops the DLL's correction from the first item of the new generation.

The written-word masks, and for each binary32 filter word a bit that says its latest write was
out of range, are kept in a RAM with one entry per channel, which every parameter write reads and
writes back. A write in the cycle after another write to the same channel takes the merged entry
of that write from a register instead of the RAM, so back-to-back words (a six-word CFG_WRITE) all
count. The fields that the checks read are kept in flops beside the channel
state, and a parameter write shows in them two cycles later. The decoder makes no request in the
cycle after a parameter write, so every check sees every earlier write.

Events wait in a queue of ``16·NUM_LANES`` entries, made of two FIFOs that are written in turn and
read in turn, so that it can take two events in one cycle. Events leave in the order they
happened. A completion enters the queue in the cycle it arrives. The event of an immediate stop
enters in the cycle after its COMMIT, ahead of any completion of that cycle, so a completion that
arrives in the same cycle as an immediate stop's COMMIT leaves before the stop's event.

Each channel has two places in the queue, so the queue is never full and no event is dropped. A
place is taken when the store accepts a COMMIT (for its completion, or for the ``STOP_DONE`` of an
immediate stop) or a reservation of the channel as a hand-over target (for its ``START_DONE``). It
is given back when the host interface takes the event, or by a release. A COMMIT or reservation
that finds both places of its channel taken is refused with ``BUSY``. The places are counted at the
start of the cycle, so a place that the host interface frees in a cycle can be taken from the next
one. The events and completions of other channels never make the store refuse a request.

.. list-table:: Context store registers (window ``0x9000``)
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x000``
     - ``CTX_COMMITS``
     - RC
     - 0
     - accepted COMMIT requests
   * - ``0x004``
     - ``CTX_CFG_WRITES``
     - RC
     - 0
     - accepted CFG_WRITE requests
   * - ``0x008``
     - ``CTX_REJECT_BUSY``
     - RC
     - 0
     - requests rejected with ``BUSY``
   * - ``0x00C``
     - ``CTX_REJECT_PARAM``
     - RC
     - 0
     - requests rejected with ``PARAM``, which no request can cause since the transition search
       is built (kept for software that reads it)
   * - ``0x010``
     - ``CTX_EVENTS``
     - RC
     - 0
     - completion events written
   * - ``0x014``
     - ``CTX_REJECT_INCOMPLETE``
     - RC
     - 0
     - COMMIT requests rejected with ``INCOMPLETE``
   * - ``0x018``
     - ``CTX_REJECT_SHORT_CODE``
     - RC
     - 0
     - COMMIT requests rejected with ``SHORT_CODE``
   * - ``0x01C``
     - ``CTX_REJECT_MODE``
     - RC
     - 0
     - COMMIT requests rejected with ``MODE``
   * - ``0x020``
     - ``CTX_REJECT_NONFINITE``
     - RC
     - 0
     - COMMIT requests rejected with ``NONFINITE``
   * - ``0x400 + 4·c``
     - ``CTX_STATUS``
     - RO
     - 0
     - channel ``c`` (reads zero from ``8·NUM_LANES`` on): ``[0]`` running, ``[1]`` generation,
       ``[2]`` staging busy, ``[4:3]`` pending commit (0 none, 1 start, 2 reconfiguration,
       3 stop), ``[5]`` reload loop, ``[6]`` reload filter of the latest commit, ``[7]`` data
       flag of bank 0, ``[8]`` of bank 1, ``[9]`` ``M`` above 1 in bank 0, ``[10]`` in bank 1

Counters are 32 bits wide and saturate.
