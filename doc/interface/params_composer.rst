.. list-table:: Composer parameters (unit 3)
   :header-rows: 1

   * - Word
     - Name
     - Fields
   * - ``0x00``
     - ``CTRL``
     - ``[0]`` carrier-aided code, ``[1]`` recapture at a reconfiguration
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
       sample

The composer reads the bank that the item's generation bit selects. The host must write
``CAR_RATE`` with the lane's ``CAR_RATE``, because the composer's word replaces the lane's at the
first update. A limit pair with ``MIN`` above ``MAX`` is not checked, and its words are then
undefined.

Composer arithmetic
^^^^^^^^^^^^^^^^^^^

The composer prepares the words for epoch ``k + 1`` from item ``k`` of every running channel,
whether the item is an update or an epoch item. The arithmetic below is exact integer arithmetic
on signed values. No intermediate value wraps. Every value marked 48-bit is in units of 2^-48
cycle (or chip) per sample, that is a 32-bit word with 16 fraction bits below it. ``⌊x⌋`` rounds
towards minus infinity, and ``sat32(x)`` clamps ``x`` to the signed 32-bit range.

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
     - carrier loop output of the channel's latest update item (``car_corr``)
   * - ``Lk``
     - 32, signed
     - code loop output of the channel's latest update item (``code_corr``)
   * - ``rc``, ``rk``
     - 16, unsigned
     - rounding residues of the carrier and code words, 2^-48
   * - ``Fk``
     - 50, signed
     - sum of the channel filter's frequency steps, 2^-48
   * - ``kal``
     - 1
     - the channel's latest update item was in Kalman mode
   * - ``gen``, ``active``
     - 1, 1
     - generation of the latest item, and whether the channel has had an item since its start

After a reset every channel is inactive. The carrier per-channel frequency correction is
``Bc + Lc·2^16 + Fk`` and the code correction ``Bk + Lk·2^16``. An update item is in Kalman mode
when its filter result says so (``kalman``), and its steps are then the filter's.

For each item the composer takes these steps in order:

#. *Completion.* The item starts the channel when its dump flags say ``start`` or the channel is
   inactive. It is a reconfiguration when it does not start the channel and its generation bit
   differs from ``gen``. It captures when it starts the channel, or when it is a reconfiguration
   and ``CTRL[1]`` of the item's bank is set. The host sets that bit when the commit reloads the
   NCO or the loop state, and clears it when both carry over.
#. *Loop outputs.* A scalar update item sets ``Lc = car_corr`` and ``Lk = code_corr`` from its
   loop result. When ``kal`` is set, it first adds ``(Lc − car_corr)·2^16`` to ``Fk``, with the
   old ``Lc``, so that the correction does not step when a channel leaves Kalman mode. A Kalman
   update item keeps ``Lc`` and ``Lk`` and adds its frequency step, sign-extended, to ``Fk``. An
   item that captures sets ``Lc``, ``Lk``, ``Fk`` and ``kal`` to 0 before this step. Any other
   epoch item keeps them. Every update item then sets ``kal`` to its mode.
#. *Aiding.* ``D`` is the 48-bit aiding Doppler of the channel in carrier cycles per sample. It is
   0 in this build, which has no aiding store.
#. *Code Doppler.* ``S = D + Lc·2^16 + Fk`` when ``CTRL[0]`` is set, and ``S = D`` otherwise. Then
   ``K = ⌊sat32(⌊S / 2^8⌋) · RATIO / 2^24⌋``, a 48-bit code Doppler.
#. *Capture.* When the item captures, ``Bc = (car_freq − CAR_IF)·2^16 − D``,
   ``Bk = (code_rate − CODE_NOM)·2^16 − K``, and ``rc = rk = 0``, where ``car_freq`` and
   ``code_rate`` are the item's words at the epoch.
#. *Sums.* ``Tc = CAR_IF·2^16 + D + Bc + Lc·2^16 + Fk + rc`` and
   ``Tk = CODE_NOM·2^16 + K + Bk + Lk·2^16 + rk``.
#. *Saturation and residue.* For the carrier, with ``T = Tc``, ``MIN = CAR_MIN`` and
   ``MAX = CAR_MAX``: if ``T < MIN·2^16`` the word is ``MIN``, if ``T ≥ (MAX + 1)·2^16`` the word
   is ``MAX``, and in both cases the new residue is 0 and the word is saturated. Otherwise the word
   is ``⌊T / 2^16⌋`` and the new residue is ``T mod 2^16``. The code word is formed in the same way
   from ``Tk``, ``CODE_MIN`` and ``CODE_MAX``.
#. *Write-back.* ``gen`` takes the item's generation bit and the channel becomes active. A final
   item makes it inactive instead.

A capture therefore makes the first carrier word ``car_freq + car_corr`` and the first code word
``code_rate + code_corr`` (``car_freq`` and ``code_rate`` alone on an epoch item), so a start
never steps the words. Between captures and saturations, the sum of the 32-bit words over any run
of items, times 2^16, differs from the sum of the 48-bit values ``Tc − rc`` (or ``Tk − rk``) by
less than 2^16, so the mean rate is exact.

The pending update of the item has ``target = seq + 1`` and the item's generation bit. Set A holds
the carrier word, ``CAR_RATE``, the code word and a phase step, which is the filter's phase step
for a Kalman update item and 0 otherwise. Set B is invalid
(``b_valid = 0``, every word and the stamp 0) until aiding exists. ``sat`` is set when either word
was saturated. A final item writes no pending update.

The composer reports the item to the scheduler in the cycle that it writes the channel's state,
and in the same cycle it reports to the context store: ``DONE_START`` for an item that starts the
channel, ``DONE_COMMIT`` for a reconfiguration and ``DONE_STOP`` for a final item, each with the
item's epoch time. An update item also produces a tracking record whose words 23 to 25 are set A.
The record's word 0 bit 27 is the pending update's ``sat``.
