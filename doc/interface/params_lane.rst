Channel parameters
~~~~~~~~~~~~~~~~~~

A parameter address has the unit in bits ``[15:8]`` and the word in bits ``[7:0]``. Unit 0 is the
lane, 1 extended integration, 2 the loop unit, 3 the composer and 4 the channel filter. Words not
listed are rejected by CFG_WRITE (reason ``PARAM``). Unused bits are written as zero and ignored.

.. list-table:: Lane parameters (unit 0)
   :header-rows: 1

   * - Word
     - Name
     - Fields
   * - ``0x00``
     - ``CODE``
     - ``[13:0]`` code length in chips (1 to 10,230), ``[19:14]`` memory code number,
       ``[20]`` source (1 memory, 0 Gold), ``[21]`` BOC(1,1), ``[22]`` band (0 L1/E1, 1 L5/E5a)
   * - ``0x01``
     - ``G1_CTRL``
     - ``[13:0]`` feedback mask, ``[17:14]`` length in stages (0 to 14)
   * - ``0x02``
     - ``G1_STATE``
     - ``[13:0]`` initial state, ``[27:14]`` reload count (0 for none)
   * - ``0x03``
     - ``G2_CTRL``
     - as ``G1_CTRL``
   * - ``0x04``
     - ``G2_STATE``
     - as ``G1_STATE``
   * - ``0x05``
     - ``TAPS_A``
     - ``[9:0]`` VE offset, ``[19:10]`` E offset, ``[29:20]`` P offset, signed, 1/256 chip,
       −512 to +511
   * - ``0x06``
     - ``TAPS_B``
     - ``[9:0]`` L offset, ``[19:10]`` VL offset
   * - ``0x07``
     - ``FRAME``
     - ``[4:0]`` N, code periods per block (1 to 20), ``[7:5]`` M, blocks per interval (1 to
       ``MAX_M``), ``[14:8]`` secondary code length (1 to 100, 1 for none), ``[19:15]`` first
       period, ``[22:20]`` first block, ``[29:23]`` first secondary index
   * - ``0x08``
     - ``CAR_FREQ``
     - carrier frequency word loaded at a start or reload, 2^-32 cycle per sample
   * - ``0x09``
     - ``CAR_RATE``
     - carrier frequency rate, 2^-64 cycle per sample per sample
   * - ``0x0A``
     - ``CODE_RATE``
     - code rate, 2^-32 chip per sample
   * - ``0x0B``
     - ``CODE_FRAC``
     - chip fraction at a start
   * - ``0x0C``
     - ``CAR_PHASE``
     - carrier phase fraction at a start (the cycle count starts at 0)

A value out of its range (a generator length above 14, N of 0 or above 20, M of 0 or above ``MAX_M``, a secondary length of 0 or
above 100, a code length of 0 or above 10,230, a first period, block or index outside its
framing) is rejected by CFG_WRITE with reason ``PARAM``, and nothing of that command is written.

Early taps have positive offsets, because a positive offset reads a chip that the prompt reaches
later, and late taps have negative offsets (for example VE +256, E +128, P 0, L −128, VL −256 for
a spacing of one chip between E and L). The code discriminator's sign assumes this.

For GPS L1 C/A, G1 has mask ``0x204`` and G2 mask ``0x3A6``, both of length 10 with no reload, G1
starts at all ones and G2 at the state that gives the PRN's delay. For L5, XA has 13 stages and a
reload count of 8,190, and XB 13 stages with the PRN's initial state. The code length is 1,023 or
10,230.
