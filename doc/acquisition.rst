Acquisition engine
==================

FFT pipelines
-------------

The engine has two streaming 4,096-point FFT pipelines. ``yf_acq_fft_fwd`` computes the forward
DFT

.. math::

   X[k] = \sum_{n=0}^{4095} x[n] \, e^{-j 2 \pi n k / 4096}

with a radix-2\ :sup:`2` single-delay feedback (SDF) pipeline, decimation in frequency. It takes
its input in natural order and delivers its output in bit-reversed order. ``yf_acq_fft_inv``
computes the inverse DFT without the factor 1/4096,

.. math::

   x[n] = \sum_{k=0}^{4095} X[k] \, e^{+j 2 \pi n k / 4096},

with a radix-2\ :sup:`2` SDF pipeline in decimation in time. It takes its input in bit-reversed
order and delivers natural order, so the output of the forward pipeline can feed it directly.

.. list-table:: Ports of ``yf_acq_fft_fwd`` and ``yf_acq_fft_inv``
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_clk``
     - 1
     - clock
   * - ``i_rst_n``
     - 1
     - synchronous reset, active low
   * - ``i_valid``
     - 1
     - an input beat
   * - ``i_re``, ``i_im``
     - ``IN_W``, signed
     - input sample
   * - ``o_valid``
     - 1
     - an output beat
   * - ``o_re``, ``o_im``
     - ``OUT_W``, signed
     - output sample
   * - ``o_index``
     - 12
     - natural-order index of the output sample (``k`` forward, ``n`` inverse)

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Range
     - Meaning
   * - ``IN_W``
     - 2 to 19
     - bits per input rail
   * - ``OUT_W``
     - at least ``IN_W + 13``, default ``IN_W + 13``
     - bits per output rail

Structure
~~~~~~~~~

The forward pipeline is a chain of twelve radix-2 SDF butterfly stages with delays of 2,048, 1,024
and so on down to 1 beat. The inverse pipeline has the same stages in the opposite order, with
delays from 1 up to 2,048. A stage with delay ``D`` works on spans of ``2D`` positions. In the
first half of a span it stores its input in the delay line and sends out the differences stored
during the previous span. In the second half it sends out the sums of the stored and the new
samples and stores their differences. The stages form six pairs, with a twiddle multiplier
between two pairs.

Delay lines of up to 512 bits are shift registers. A longer line is a single-port RAM behind
``yf_ram_sp`` whose words hold two samples, so the line reads a word on even beats and writes one
on odd beats. A read returns its word in the cycle after the beat, and a register holds it until
the beats that need it. ``yf_ram_sp`` keeps lines of up to 4,096 bits in flops and tiles larger
ones with macros.

Every register moves on input beats only, and each stage tracks the stream position of its input.
A flag travels with the samples and marks those that belong to a frame, so the samples left over
from before a reset are never shown on ``o_valid``. A reset therefore needs no clearing of the
delay lines.

Framing and order
~~~~~~~~~~~~~~~~~

The first input beat after reset is sample 0 of a frame, and frames follow back to back, 4,096
beats each. There is no ready signal. The pipeline moves only on input beats, so every internal
register holds its value while ``i_valid`` is low. A user flushes the last frame by feeding the
next frame or zeros.

The ``m``-th output beat of a frame carries stream position ``m``. For the forward pipeline that
is ``X[k]`` with ``k`` the 12-bit reversal of ``m``, and for the inverse pipeline it is ``x[m]``.
The input of the inverse pipeline at stream position ``m`` must be ``X[k]`` with ``k`` the 12-bit
reversal of ``m``. ``o_index`` gives ``k`` or ``n`` for every output beat.

Latency
~~~~~~~

Both pipelines have a latency of ``FFT_LATENCY`` = 4,121 beats (``yf_acq_fft_pkg``). Counting
input beats from 0 after reset, output beat ``j`` (also counted from 0 after reset) is presented,
with ``o_valid`` high for one cycle, in the cycle after input beat ``j + 4121``. So ``o_valid``
stays low for the first 4,121 beats after reset, and afterwards it follows ``i_valid`` with one
cycle of delay. The latency is 4,095 beats of reordering, one register per butterfly stage (11
beyond the last) and three per twiddle multiplier (five multipliers).

Scaling
~~~~~~~

The pipelines keep full growth. Stage ``s`` (1 to 12) of the twelve radix-2 butterfly stages
delivers rails of ``IN_W + s + 1`` bits, and a twiddle multiplier keeps the width of its input.
Every intermediate value after ``s`` stages is a sum of ``2^s`` input samples, each turned by a
factor of unit magnitude, so its magnitude is at most ``2^s * sqrt(2) * 2^(IN_W-1)``, about 71%
of ``2^(IN_W+s)``. With the error bound below added, every rail stays below 81% of its range for
every ``IN_W`` from 2 to 19, so no input in range can overflow. Assertions in the butterfly
stages and multipliers check this on every sample that belongs to a frame. The output has
``IN_W + 13`` significant bits and is sign-extended to ``OUT_W``.

Twiddles and rounding
~~~~~~~~~~~~~~~~~~~~~

The stages are grouped in pairs. Inside a pair the only rotations are by ``-j`` (forward) or
``+j`` (inverse), which are exact. Five complex multipliers sit between the pairs, after stages 2,
4, 6, 8 and 10. Let ``L`` be the smaller delay of a pair (1, 4, 16 and so on), and for a sample
at stream position ``m`` let ``q = floor(m / L) mod 4`` be its quarter and ``i = m mod L`` its
offset within the quarter.

* The second stage of a pair turns its input by ``-j`` (forward) or ``+j`` (inverse) where
  ``q = 3``, before the butterfly.
* In the forward pipeline the multiplier after the pair multiplies the sample by
  ``exp(-j 2 pi i p / (4L))``, where ``p`` is 0, 2, 1 or 3 for ``q`` = 0, 1, 2 or 3. In the
  inverse pipeline the multiplier before the pair uses the conjugate factor.

A twiddle factor is ``c + j d`` with ``c`` and ``d`` 16-bit signed numbers with
14 fraction bits, so 1.0 is 16,384. The values come from a quarter-wave table of 1,024 entries,
``16384 * cos(2 pi r / 4096)`` rounded to the nearest integer for ``r`` from 0 to 1,023, which
``rtl/acq/gen_twiddle.py`` generates into ``rtl/acq/yf_acq_twiddle_pkg.sv``. The cosine of a
quarter turn is zero and is not stored. The other quadrants use the same entries with sign
changes, so ``|c - cos|`` and ``|d - sin|`` are at most ``2^-15``. The inverse pipeline uses the
conjugate factors.

A multiplier forms ``a c - b d`` and ``a d + b c`` exactly and rounds each rail to an integer by
adding one half and truncating (round half up), so the rounding error of a rail is at most one
half. With these rules the output is defined bit for bit, and ``dv/tb/acq/fft_model.py`` models
it in Python.

Error bound
~~~~~~~~~~~

We bound the error of the complex output against the exact DFT. Let ``A`` be the largest input
magnitude of the frame, ``e`` the largest twiddle error magnitude ``|t_hat - t|`` over the table
(at most ``sqrt(2) * 2^-15``) and ``r = sqrt(2)/2`` the largest rounding error magnitude of a
multiplier. Starting from ``E = 0``, each butterfly stage ``s`` doubles ``E``, and each multiplier
after stage ``s`` replaces it with ``(1 + e) E + e 2^s A + r``. The ``E`` after stage 12 bounds
``|X_rtl[k] - X[k]|`` for every ``k``, and so also the error of each rail. For full-scale inputs
of ``IN_W`` = 8 it is about 1,100, against outputs of up to ``2^20``.

The same recursion on the L2 norm of the frame's error vector, with ``sqrt(2)`` per stage,
``2^(s/2) ||x||`` in place of ``2^s A`` and ``64 r`` in place of ``r``, bounds the frame error
energy. The tests check every output against the first bound and every complete frame against
the second, with the exact DFT taken from numpy. They also require every output to equal the
fixed-point model, and the vector generator stops if the model itself breaks either bound.

Synthesis
~~~~~~~~~

Each pipeline was synthesized alone at ``IN_W`` = 19 with ``make synth SYNTH_TOP=yf_acq_fft_fwd
SYNTH_PARAMS=IN_W=19 TOP_FILES=syn/acq_fft.f`` (and ``yf_acq_fft_inv``). Both meet the 1,667 ps
clock by the layout estimate of synthesis, the forward pipeline with 9 ps and the inverse with
14 ps to spare. The forward pipeline uses 25 RAM macros and the inverse 32, because the inverse
has its long delay lines at the end, where the rails are widest.
