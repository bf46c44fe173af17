.. list-table:: Composer parameters (unit 3)
   :header-rows: 1

   * - Word
     - Name
     - Fields
   * - ``0x00``
     - ``CTRL``
     - ``[0]`` carrier-aided code
   * - ``0x01``
     - ``CAR_IF``
     - band IF word, signed, 2^-32 cycle per sample
   * - ``0x02``
     - ``CODE_NOM``
     - nominal code rate, signed, 2^-32 chip per sample
   * - ``0x03``
     - ``RATIO``
     - chip-to-carrier ratio, unsigned, 2^-32 (for example 2,788,953 for GPS L1 C/A, which is
       1/1540)
   * - ``0x04``
     - ``CAR_MIN``
     - lowest carrier word, signed
   * - ``0x05``
     - ``CAR_MAX``
     - highest carrier word, signed
   * - ``0x06``
     - ``CODE_MIN``
     - lowest code rate word, signed
   * - ``0x07``
     - ``CODE_MAX``
     - highest code rate word, signed
   * - ``0x08``
     - ``CAR_RATE``
     - carrier frequency rate written into every pending update, 2^-64 cycle per sample per
       sample. A write of the lane's ``CAR_RATE`` (lane word ``0x09``) to a channel and bank
       writes this word too, so the host writes the rate once, in the lane's bank.
   * - ``0x09``
     - ``AID_SCALE``
     - range rate to carrier Doppler, unsigned, 2^55/(λ·fs) cycle per sample per m/s (about
       2,524,000,000 for L1 and 1,885,000,000 for L5 at 75 MS/s)
   * - ``0x0A``
     - ``AID_ACC_SCALE``
     - range acceleration to carrier rate, unsigned, 2^74/(λ·fs²) (about 17,650,000 for L1)
   * - ``0x0B``
     - ``PERIOD``
     - nominal windows per code period, unsigned (75,000 for a 1 ms code)

The composer reads the bank that the item's generation bit selects. A limit pair with ``MIN`` above ``MAX`` is not checked, and its words are then
undefined.

Composer arithmetic
^^^^^^^^^^^^^^^^^^^

The composer prepares the words for epoch ``k + 1`` from item ``k`` of every running channel,
whether the item is an update or an epoch item. The arithmetic below is exact integer arithmetic
on signed values. No intermediate value wraps. Every value marked 48-bit is in units of 2^-48
cycle (or chip) per sample, that is a 32-bit word with 16 fraction bits below it. ``⌊x⌋`` rounds
towards minus infinity, ``sat32(x)`` clamps ``x`` to the signed 32-bit range, and times are
64-bit window counts.

Each channel holds this state:

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Meaning
   * - ``Bc``
     - 50, signed
     - carrier base term, 2^-48
   * - ``Bk``
     - 50, signed
     - code base term, 2^-48
   * - ``Lc``
     - 32, signed
     - carrier loop output of the channel's latest scalar update item (``car_corr``)
   * - ``Lk``
     - 32, signed
     - code loop output of the channel's latest scalar update item (``code_corr``), 0 after a
       capture and after every item of a bank in Kalman mode
   * - ``rc``, ``rk``
     - 16, unsigned
     - rounding residues of the carrier and code words, 2^-48
   * - ``Fk``
     - 50, signed
     - sum of the channel filter's frequency steps, 2^-48, saturated
   * - ``kal``
     - 1
     - the channel's latest update item was in Kalman mode
   * - ``gen``, ``active``
     - 1, 1
     - generation of the latest item, and whether the channel has had an item since its start
   * - ``cn0``
     - 16
     - loop C/N0 of the channel's latest update item since its start, 0 before the first
   * - ``Q``
     - 4 entries
     - the aiding queue (below)
   * - ``Dr``, ``aided``
     - 48 signed, 1
     - aiding reference Doppler, and whether the latest composition had a set A entry
   * - ``P``, ``E``
     - 64, 64
     - predicted epoch time and epoch time of the latest composed item

After a reset every channel is inactive. The carrier per-channel frequency correction is
``Bc + Lc·2^16 + Fk`` and the code correction ``Bk + Lk·2^16``. An update item is in Kalman mode
when its filter result says so (``kalman``), and its steps are then the filter's.

For each item the composer takes these steps in order:

#. *Completion.* The item starts the channel when its dump flags say ``start`` or the channel is
   inactive. It is a reconfiguration when it does not start the channel and its generation bit
   differs from ``gen``. It captures when it starts the channel, or when it is a reconfiguration
   whose commit reloads the NCO or the loop state (COMMIT argument ``[1]`` or ``[2]``). The
   context store keeps these flags for each generation of a channel, and the composer reads those
   of the item's generation.
#. *Loop outputs.* A scalar update item sets ``Lc = car_corr`` and ``Lk = code_corr`` from its
   loop result. When ``kal`` is set, it first adds ``(Lc − car_corr)·2^16`` to ``Fk``, with the
   old ``Lc``, so that the correction does not step when a channel leaves Kalman mode. A Kalman
   update item keeps ``Lc``, sets ``Lk`` to 0 and adds its frequency step, sign-extended, to
   ``Fk``. An item that captures sets ``Lc``, ``Lk``, ``Fk`` and ``kal`` to 0 before this step.
   Any other epoch item keeps them. An item of a bank in Kalman mode (filter ``CTRL[0]`` of the
   bank that its generation bit selects) then sets ``Lk`` to 0, whatever its kind. The composer
   keeps that bit of each bank from the filter's parameter writes, as the update scheduler does,
   so the update items of such a bank are Kalman update items. Every update item then sets
   ``kal`` to its mode and ``cn0``
   to its loop result's ``cn0``. An epoch item that starts the channel sets ``cn0`` to 0. A sum
   that leaves the signed 50-bit range makes ``Fk`` its nearest limit, and the item's ``Fk`` is
   then saturated.
#. *Aiding.* The predicted epoch time is ``P = epoch_time + PERIOD``. The composer selects the
   sets A and B from ``Q`` as described under "Aiding" and forms the aiding terms ``G_A`` and
   ``G_B`` (48-bit), with ``G_A = 0`` when set A has no entry.
#. *Code Doppler.* For each set X with a term, ``S_X = G_X + Lc·2^16 + Fk`` when ``CTRL[0]`` is
   set, and ``S_X = G_X`` otherwise. Then ``K_X = ⌊sat32(⌊S_X / 2^8⌋) · RATIO / 2^24⌋``, a
   48-bit code Doppler.
#. *Capture.* When the item captures, ``Bc = (car_freq − CAR_IF)·2^16``,
   ``Bk = (code_rate − CODE_NOM)·2^16``, and ``rc = rk = 0``, where ``car_freq`` and
   ``code_rate`` are the item's words at the epoch. ``G_A`` is always 0 at a capture. ``Bk`` holds
   no part of ``K_A``, so the code share of the item's own carrier correction or frequency step
   reaches the code word like that of every later item.
#. *Sums.* ``Tc_X = CAR_IF·2^16 + G_X + Bc + Lc·2^16 + Fk + rc`` and
   ``Tk_X = CODE_NOM·2^16 + K_X + Bk + Lk·2^16 + rk``, with the residues as they were before this
   step, for both sets.
#. *Saturation and residue.* For the carrier, with ``T = Tc_X``, ``MIN = CAR_MIN`` and
   ``MAX = CAR_MAX``: if ``T < MIN·2^16`` the word is ``MIN``, if ``T ≥ (MAX + 1)·2^16`` the word
   is ``MAX``, and in both cases the residue is 0 and the word is saturated. Otherwise the word
   is ``⌊T / 2^16⌋`` and the residue is ``T mod 2^16``. The code word is formed in the same way
   from ``Tk_X``, ``CODE_MIN`` and ``CODE_MAX``. Set A's residues become the new ``rc`` and
   ``rk``. Set B's are dropped.
#. *Write-back.* ``gen`` takes the item's generation bit, ``P`` and ``E`` take the item's
   predicted epoch time and epoch time, and the channel becomes active. A final item makes it
   inactive instead and empties ``Q``.

A capture therefore makes the first carrier word ``car_freq + car_corr`` and the first code word
``code_rate + code_corr + ⌊K_A / 2^16⌋`` (``car_freq`` and ``code_rate`` alone on an epoch item).
``K_A`` is 0 unless ``CTRL[0]`` is set, and is then the code share of the carrier correction that
the same item applies, so a start steps neither word beyond its own loop or filter correction.
Between captures and saturations, the sum of the set A words over any run of items, times 2^16,
differs from the sum of the 48-bit values ``Tc_A − rc`` (or ``Tk_A − rk``) by less than 2^16, so
the mean rate is exact.

The pending update of the item has ``target = seq + 1``, the item's generation bit and ``cn0``.
Set A holds the carrier word, the rate word, the code word and a phase step, which is the
filter's phase step for a Kalman update item and 0 otherwise. The rate word is the entry's ``R``
(below) when set A has an entry, and ``CAR_RATE`` otherwise. When set B has an entry,
``b_valid`` is 1, ``b_stamp`` is the entry's stamp and set B holds its own carrier and code
words, its entry's ``R`` and the same phase step. Otherwise ``b_valid`` is 0 and set B and
``b_stamp`` are 0. ``sat`` is set when any word of set A, or of a valid set B, was saturated, or
when the item's ``Fk`` was saturated. A final item writes no pending update.

The composition of an item ends 35 cycles after the composer takes it, and the composer then
writes the channel's state and the pending update. The item goes on to the output stage, which
reports it to the scheduler and, in the same cycle, to the context store: ``DONE_START`` for an
item that starts the channel, ``DONE_COMMIT`` for a reconfiguration and ``DONE_STOP`` for a final
item, each with the item's epoch time. An update item also produces a tracking record whose words
23 to 25 are set A. The record's word 0 bit 27 is the pending update's ``sat``. Reports and records
leave in item order, and an update item holds the output stage until its record's last beat is
taken, so they can wait for the record path while the compositions go on.

Code rate in Kalman mode
^^^^^^^^^^^^^^^^^^^^^^^^

No loop closes the code in Kalman mode. The channel filter steers the carrier, the code follows
the carrier through ``CTRL[0]``, which the context store requires in Kalman mode, and the host
steers what is left through aiding. ``Lk`` is 0 for every item of a Kalman bank and stays 0
after a Kalman stint until the next scalar update item. The rules above then give

``Tk_X = CODE_NOM·2^16 + K_X + Bk + rk`` with ``K_X`` from ``S_X = G_X + Lc·2^16 + Fk``,

that is the code rate captured at the channel's last capture, plus the code share of every
carrier correction since then (loop outputs and filter steps), plus that of the change of the
aiding Doppler since aiding became active. No loop code correction is held, so the code moves
only with the carrier and with the host's aiding. At each change of mode:

* *Into Kalman mode.* The context store accepts a flip from a scalar bank to a Kalman bank only
  with reload filter, and with reload loop only when reload NCO is set too (see the ``MODE``
  check). A flip with reload NCO captures from the bank's code rate. A flip with reload filter
  alone does not capture, and its first item sets ``Lk`` to 0 like every item of the Kalman bank,
  so every word of the new generation is composed without the DLL's last correction. The first
  of these words load at the second epoch after the flip, because the lane discards the set of
  the flip dump, which has the old generation. Until then the NCO runs the set that the lane
  loaded at the flip, which still holds ``Lk``.
* *Start in Kalman mode.* A capture clears ``Lc``, ``Lk`` and ``Fk``, and ``Bk`` is the captured
  code rate alone, so the first code word is ``code_rate`` plus the code share of the first
  frequency step.
* *Reconfiguration that keeps the filter.* A flip between two Kalman banks captures only with
  reload filter set (see the ``MODE`` check of the context store). Otherwise ``Bk``, ``Lc`` and
  ``Fk`` carry over, ``Lk`` stays 0, and the words follow the new bank's ``CODE_NOM``,
  ``RATIO`` and limits from the first item of the new generation on.
* *Out of Kalman mode.* The loop unit holds its code filter at zero while the channel is in
  Kalman mode (see "Code filter" of the loop unit), so the first scalar update item after a
  Kalman one sets ``Lk`` to the first output of a DLL that starts from a zero state. The code
  rate therefore continues from the Kalman-mode rate, and the DLL moves it only by what it
  measures from that item on.

The filter's code correction (step 3 of "Update" of the channel filter) takes off only
``β·Δfs``, so the filter assumes that in Kalman mode the code word moves only by the code share of
the carrier word's steps. Every set that a Kalman bank composes meets this, because ``Lk`` is 0 in
all of them and ``Bk`` changes only at a capture, which in Kalman mode always starts the filter
from its bank (see the ``MODE`` check). The filter's first interval begins at the flip, so the two
code periods that still run with ``Lk`` fall into that interval, or into the first two intervals
at one period per interval. With ``n`` samples per period they add a code error of at most
``2·|Lk|·n·2^-32`` chip (1.75e-4 chip at 5 units and 75,000 samples), which the filter sees
through its code measurements like any initial code error. From the second epoch after the flip
the code rate is exactly what the filter predicts.
A host that needs the code rate held across the switch can capture with reload NCO and write the
intended code rate into the bank.

Aiding
^^^^^^

An AIDING command gives a channel an entry: range rate ``rr`` (word 1), range acceleration
``acc`` (word 2) and stamp ``s`` (words 4 and 5). The composer keeps up to four entries per
channel in ``Q``, in stamp order, each with its arrival time ``a``, the receiver time in the cycle
in which the decoder presents the command to the composer. Whether a command is accepted depends
only on ``Q``, on ``a``, on the channel's ``PERIOD`` and on whether the lane runs the channel at
``a``, and ``Q`` changes only with the channel's commands and its final item. None of these
depends on how far the composer has got with other channels' items.

*Running.* A channel is running for a command when the lane's running flag of its slot is set in the
cycle in which the command is presented (``LANE_STATUS`` of the array shows the same flags). The
slot's pass of window ``T − 1``, which loads the NCOs for the start window ``T``, sets the flag, and
its pass of window ``E_f − 1``, whose sample ends the final period, clears it. Either pass changes
the flag ``8 + s`` cycles after the strobe of its window, where ``s`` is the slot, so within 16
cycles. A command with ``T + 1 ≤ a ≤ E_f − 2`` therefore finds the channel running, one with
``a ≤ T − 2`` or ``a ≥ E_f + 1`` finds it not running, and one with ``a`` in ``T − 1``, ``T``,
``E_f − 1`` or ``E_f`` can find either, depending on its cycle, on the slot and on the sample
stream. With back-to-back windows, ``a = T − 1`` finds the flag clear and ``a = E_f − 1`` finds it
set. The ``PERIOD`` of a command is that of the bank that the slot's generation bit selects in the
same cycle.

*Taking a command.* When the channel is running, the composer first drops from ``Q`` every entry
older than the newest entry whose stamp is more than 128 windows and whose arrival time is more than
``PERIOD + 128`` windows before ``a`` (``s' < a − 128`` and ``a' < a − PERIOD − 128``). It then
checks, in this order, and answers the decoder with the first reason that applies:

.. list-table::
   :header-rows: 1

   * - Condition
     - Answer
   * - the channel is not running at ``a``
     - ``NOT_RUNNING``
   * - ``Q`` is not empty and ``s ≤ s_last + 64``, where ``s_last`` is the newest stamp in ``Q``
     - ``AID_ORDER``
   * - ``Q`` holds four entries after the drop
     - ``AID_FULL``
   * - otherwise
     - ok, the entry is appended

The drop never removes the newest entry, so ``s_last`` does not depend on it. Each reject
increments its counter. An accepted entry is *visible* to the channel's latest composition when
``P − a > 64``, and the composer then recomposes (below).

The composer answers exactly 128 cycles after the command is presented, whatever the answer and
whatever it has in flight. It first finishes composing the jobs it took before the command (an
item taken in the cycle of the command counts as earlier) and the recompositions that they need,
then decides, and any recomposition of its own has written its pending update before the answer.
It takes no item from the presentation until it has decided and, when the command recomposes,
until that recomposition has been composed. Items taken after that, in the rest of the 128
cycles, are composed with the command's entry in ``Q``. A job's pending update, its channel state
and the queue bookkeeping are written when its composition ends, a fixed number of cycles after
the job is taken. Only the tracking record and the item's reports to the scheduler and the
context store wait for the record path. The command's own work is longest when the item taken in
its cycle needs a late-entry recomposition, and then ends 116 cycles after the presentation
(``composer_aid_latency``).

The drop changes no word, of a record or of a pending update, when these two conditions hold:

* every item of the channel is composed before the channel's next epoch, which the full-load
  target gives,
* ``PERIOD`` is within 64 windows of the true code period (see *Range*).

An item that is still waiting when the command is taken then has ``E > a − PERIOD − 64``, and
every later item a later epoch. Each of them sees the newest entry whose stamp is more than 128
windows and whose arrival time is more than ``PERIOD + 128`` windows before ``a``, with
``P − s > 64``, so it takes that entry or a newer one as set A, and a dropped entry would never
have been its set A or set B.

*Capacity.* After the drop, ``Q`` holds at most one entry whose stamp is more than 128 windows and
whose arrival time is more than ``PERIOD + 128`` windows before ``a``, and every entry newer than
that one. A command therefore finds room when at most two entries of the channel have a stamp of
``a − 128`` or later or an arrival time of ``a − PERIOD − 128`` or later. A host that posts a
channel's entries at least ``T`` windows apart, stamps each at most ``L`` windows after posting
it, with ``L + 128 < 3·T``, and whose commands reach the composer less than
``3·T − PERIOD − 128`` windows after posting, never meets ``AID_FULL``. For example, entries
posted every millisecond and stamped 2.7 ms ahead at 75 MS/s (``T`` = ``PERIOD`` = 75,000, ``L``
= 202,500) leave three entries in ``Q`` at each take, and each takes effect at the first epoch at
or after its stamp (``composer_aid_stream`` sends this stream at 1,000 windows per period).

*Selection.* The composition of an item with epoch time ``E`` and predicted epoch time ``P`` sees
the entries of ``Q`` that arrived by its epoch (``a ≤ E``) with ``P − a > 64``. A recomposition
sees every entry with ``P − a > 64``. Set A is the newest seen entry with ``P − s > 64``. Set B is
the entry after set A, when there is one and it is seen. With no set A entry there is no set B
either. A composition leaves ``Q`` as it is, except that a final item empties it after the
selection. A command for the channel that is accepted is presented before the lane's final pass
clears the flag, and so before the final item reaches the composer, so the final item empties
exactly the entries accepted while the channel ran. The next start window comes after the stop
completes, so every entry in ``Q`` at a start item was accepted after that start. An entry stamped
within 64 windows before ``P``, or after it, takes effect at a later epoch.

*Late entries.* The first composition or recomposition that sees an entry counts it in
``AID_LATE`` when ``s ≤ E``, the epoch time of its item, because the entry then takes effect one
or more epochs after the first epoch at or after its stamp. An entry that the drop removes before
any composition saw it is not counted. Under the drop's two conditions, an entry that arrived
while the channel had a composed item of its present run was seen by a composition or
recomposition before any drop, so its count does not follow the load. An entry that arrived
before the channel's first item was composed is seen first by that item, and a drop can remove
it before the item is composed when the load holds the item back, so then the count follows the
load (for example entries at windows 5,759 and 6,458 after a start at 4,000, a first epoch at
8,096 and a command at 10,830 with ``PERIOD`` 4,096). The records do not.

*Doppler.* For the entry of set X, with the scales of the item's bank:

* ``D0_X = ⌊(−rr) · AID_SCALE / 2^17⌋`` (48-bit Doppler at the stamp),
* ``R_X = sat32(⌊(−acc) · AID_ACC_SCALE / 2^26⌋)`` (rate word, 2^-64 cycle per sample per
  sample),
* ``dt_X = P − s``, clamped to the signed 32-bit range,
* ``D_X = D0_X + ⌊R_X · dt_X / 2^16⌋``, the entry's Doppler extrapolated to ``P``.

The extrapolation ends after 2^31 − 1 windows (28.6 s at 75 MS/s), so the host must send entries
more often than that.

*Reference.* A composition is a first activation when the item captures or ``aided`` is clear.
With a set A entry, a first activation sets ``Dr = D_A``, and otherwise ``Dr`` keeps its value.
Then ``G_A = D_A − Dr`` and ``G_B = D_B − Dr``. So when aiding first becomes active, and at every
capture, set A's words are those of the unaided formula and do not step, and from then on the
words follow the change of the aiding Doppler. ``aided`` is then set when set A had an entry and
cleared otherwise.

*Recomposition.* A recomposition repeats the composition of the channel's latest item with ``Q``
as it is then. It starts from the state that the item found (``rc``, ``rk``, ``Dr``, ``aided``,
and the same loop outputs, filter step, bases and capture), uses the same ``P``, ``E`` and bank,
and replaces what the item wrote: residues, ``Dr``, ``aided``, and the pending update with the
same target, generation, phase step and ``cn0``. A command makes one when its entry is visible and
the channel's latest composed item is an item of its present run, that is, the composer has
composed an item since the channel's start and it was not the final item. An item makes one right
after its own composition when ``Q`` then holds an entry that arrived after ``E`` and is visible to
it, before the composer takes another item or executes a command, and one recomposition covers
every such entry. The composer takes no item until that recomposition has been composed. A final
item makes none, because it empties ``Q``. An entry accepted after the start and before the
composer reaches the channel's first item is therefore taken by that item's composition when it
arrived by its epoch, and by the recomposition right after it otherwise. The words are therefore
exactly those that the item would have given with the entries already queued, whatever the order
in which the item and the commands reached the composer. A recomposition writes no record, no
completion and no report to the scheduler, so it takes no room in the output stage and never
waits for the record path. The tracking record of the item therefore holds the words of a
composition from the entries that had arrived by its epoch, whatever the load, under the drop's
two conditions. Whether an entry needs a
recomposition from its command depends on whether the composer had reached the channel's item
when it took the command, so ``AID_RECOMPOSED``, which counts only these, and the number of
pending updates written can differ with load. The words that the lane loads do not.

*Range.* A command's recomposition has written its pending update by the answer, less than 128
cycles after the command is presented. That is less than 16 windows at 8 cycles per window, the
shortest window, so the update reaches the lane before the strobe of window ``a + 17`` and is in
time for every epoch at ``a + 18`` or later, whose load is the pass of the window before it. A
visible entry has ``a ≤ P − 65``, so its recomposition is in time when the true epoch is at most
47 windows before ``P``, which ``PERIOD`` within 47 windows of the true period gives. With
``PERIOD`` 48 to 64 windows above the true period, a command that arrives in the 17 windows before
the epoch can be visible and still miss it. The lane then loads the item's own words at that
epoch and discards the recomposition's update, and the entry takes effect one epoch later.
