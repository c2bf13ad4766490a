Search
======

Boxcar
------

nsp_boxcar takes each searched row of an item from the row stream and sums
its samples over windows of w level samples. Let x(t) be the row's samples
at the level, n_s = 8 >> L the samples per item, and c_g the row's count for
item g. Samples of items before the prime start are 0, and so are their
counts. An item whose own grain lies before the prime start therefore reads
no stored history, and none of its windows is eligible.

Level 0 searches rows 0 to D - 1, and levels 1 and 2 search rows D/2 to
D - 1. The boxcar area and the boxcar's reads are laid out for these rows
before an item's rows arrive, so the final entry of the plan must hold
``max_row`` = D - 1 and ``low_row_level1`` = ``low_row_level2`` = D/2. A
commit that would run an enabled beam on a plan bank whose final entry holds
other values is refused (see *Commit and epochs* in *Registers*). This
includes the all-zero plan that the banks hold after reset, so you must load
a plan before you enable a beam.

.. list-table:: Widths
   :header-rows: 1

   * - Width index i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - w (level samples)
     - 1
     - 2
     - 4
     - 8
     - 16
     - 32
     - 64
     - 128
     - 256
   * - Evaluated at
     - every sample
     - every sample
     - every sample
     - every sample
     - every sample
     - every sample
     - last sample of the item
     - last sample of the item
     - last sample of the item

The window of width w ending at level sample t has the exact sum

.. math::

   B_w(t) = \textstyle\sum_{u = t - w + 1}^{t} x(u)

which fits 24 signed bits. The hardware forms the narrow widths from the
row's tail of recent samples and the wide widths as differences of prefix
sums. Prefix sums are kept modulo 2^24 and prefix counts modulo 2^25 (see
*External memory*), and a difference read as a 24-bit signed value gives the
same exact sum.

Window counts
-------------

A window's count is the number of valid input samples behind it, expressed
per level sample in unsigned Q.8 so that it is an integer. For the window of
width w that ends at the last sample of item g (an aligned window),

.. math::

   n_w(g) = \begin{cases}
     256\, c_g / n_s & w < n_s \\
     256 \sum_{i = g - w/n_s + 1}^{g} c_i \,/\, w & w \ge n_s
   \end{cases}

A window that ends at any other sample of item g uses the larger of the two
neighboring aligned counts, max(n_w(g), n_w(g - 1)), so a dropout can lower
an S/N but never raise it.

Width w is searched in item g only if n_w(g) >= 256 ``MIN_COUNT``, so
``MIN_COUNT`` is a number of valid input samples per level sample. Each row,
item and width that fails this test adds one to the beam's
``CountMinCountMiss``.

Noise estimate
--------------

Each row keeps a mean mu per level sample (signed Q16.8) and a variance v
per unit of count (unsigned Q16.16) in its state record. Both are integer
exponential averages with the shift k = ``NOISE_SHIFT``, updated once per
item. ``NOISE_SHIFT`` is bits 23:16 of the shadowed ``NOISE_MEAN_SEED``
register, and a value above 15 acts as 15.

Item g updates the estimate from the lagged item g - M, where M = 256 / n_s
(32, 64 and 128 items at levels 0, 1 and 2) is the widest window's length in
items. The lagged item lies just before every window that item g searches,
so no window is ever normalized by an estimate that its own samples have
reached, and a pulse never pulls the estimate that measures it. Let S be the
lagged item's sum and c its count. The boxcar takes both as differences of
prefixes, the prefix ring's entry at lag M less the same entry of the item
before, which the state record keeps.

The update is made when c > 0 and neither prefix came back uncorrectable.
With the old mu,

.. math::

   e = 256\, S - n_s\, \mu \qquad \text{(Q.8)}

   \nu = \min\Big(\mathrm{sat}_{32}\big((e^2 \cdot m + 2^{14 + x}) \gg (15 + x)\big),\; 5 v\Big)

   \mu' = \mu + ((2^{5+L} S - \mu + 2^{k-1}) \ggg k)

   v' = v + ((\nu - v + 2^{k-1}) \ggg k)

where m and x are the reciprocal of c from the shared reciprocal unit
(1/c = m 2^-15 2^-x, see *Cleaning*). With k = 0 the new values replace the
old ones. The estimate that item g uses for its S/N is the one before its
own update. For the first M items after a prime start the lagged item lies
before the prime start, reads as count 0 and leaves the estimate as it is.

The lagged item's variance nu is clipped at 5 v, so a lagged item that holds
a pulse raises v by at most 4 v 2^-k for the windows after the pulse. A noise
level that really rises still moves v up by this step in every item, so the
estimate follows it, M items late. On Gaussian noise alone v settles where
it equals the mean of min(nu, 5 v), at 0.948 of the true variance, so S/N
reads 2.7% high.

When an item's grain equals the prime start and the beam is in PRIME, mu and
v are seeded from ``NOISE_MEAN_SEED`` (signed Q8.8, sign-extended) and
``NOISE_VAR_SEED`` (unsigned Q16.16). In REJOIN they keep their stored
values. In PRIME and in REJOIN the item whose grain equals the prime start
takes the row's prefix sum, prefix count, lagged prefix and previous item as
0 and clears the row's restart grain, because the stored record belongs to
the history before the prime start.

Settling
~~~~~~~~

When a beam's history began in PRIME, its estimate settles before any of
its windows is searched. nsp_rfi first settles its channel gains over R
grains (see *State update* in *Cleaning*), and the boxcar then measures mu
and v over a settle span of B lagged items, where B is 2^s for
``NOISE_SETTLE`` = s from 1 to 12 and 0 when ``NOISE_SETTLE`` is 0. A value
above 12 acts as 12. ``NOISE_SETTLE`` is bits 27:24 of ``NOISE_MEAN_SEED``.
The lagged item of item g takes the place j = g - p - M - R in the span,
where p is the prime start.

.. list-table:: Noise update in a history that began in PRIME
   :header-rows: 1
   :widths: 25 75

   * - Place j
     - Update
   * - j < 0
     - None. The lagged item lies before the prime start or was cleaned
       while nsp_rfi was still settling.
   * - 0 <= j < B
     - Shift min(k, floor(log2(j + 1))), so the first lagged item replaces
       the seed and the estimate is a running average of the span
   * - j >= B
     - Shift k

With B > 0, a window of item g is searched only when j >= B, so the first
searched item lies M + R + B items after the prime start. After a REJOIN the
stored estimate is kept, every item updates with the shift k and no window
waits for the spans, so the rejoin bound does not move. A measured estimate
is only as good as the items behind it. Each item gives one degree of
freedom, so after B items v is off by about sqrt(2 / B) of itself, and you
should set ``NOISE_SETTLE`` to ``NOISE_SHIFT`` unless ``NOISE_VAR_SEED``
already holds the variance of the cleaned rows. With ``NOISE_SETTLE`` = 0 the
seeds stand until the lagged items pass nsp_rfi's span. A beam can enter RUN
before its estimate has settled, so the boxcar keeps one bit per beam that
says whether the beam's history began in PRIME.

S/N
---

The S/N of width w at sample t is

.. math::

   \mathrm{S/N}(w) = (B_w - w \mu)\; g_w\, h_w, \qquad
   g_w = 1/\sqrt{v\, n_w}, \qquad h_w = 1/\sqrt{w}

with mu, v and n_w taken as the real values of their fixed-point codes. It is
reported as ``SnrW`` = 16 bits unsigned with ``SnrFracW`` = 6 fraction bits
(Q10.6), rounded to nearest, with negative values reported as 0 and values
above 1,023.984 saturated to 65,535. A window with v n_w = 0 is not searched.

The RTL takes h_w from a constant table of round(2^15 / sqrt(w)) and forms
g_w as the product of 1/sqrt(v) and 1/sqrt(n_w). The contract is that the
reported S/N lies within 0.2% plus one LSB of the formula above evaluated in
floating point on the same integer inputs. A hit whose S/N lies within that
band of a threshold may be reported or not, and the testbench allows for it.

S/N accuracy
------------

For injected pulses at S/N 10 and above, the reported S/N must be within 5%
of the floating-point reference. The reference subtracts the zero-DM mean of
every time sample from the normalized data, as nsp_rfi does, dedisperses by
brute force along the ideal sweeps rounded to whole input samples and searches
the same boxcar grid, so it evaluates the widths from 64 up only at the last
sample of an item. Its S/N is a window's sum over the square root of the
window's valid count, in units of the noise sigma of the input.

The target assumes the settings of the accuracy check. ``MEAN_SHIFT`` and
``SPREAD_SHIFT`` are 8, because with both at 4 the reference model's S/N
came out 4 to 6.5% low. ``NOISE_SHIFT`` is 10. ``RFI_SETTLE`` is 5, so nsp_rfi
settles over 32 grains, after which its channel gains are within 0.1% on
average. ``NOISE_SETTLE`` is 0, because ``NOISE_VAR_SEED`` holds the variance
of a cleaned row (16^2 per unit of count) and a measured estimate would need
about 2^``NOISE_SHIFT`` items to come as close (see *Settling*).

.. list-table:: Residual error of the settled estimates
   :header-rows: 1
   :widths: 40 60

   * - Estimate
     - Residual at the end of its span
   * - nsp_rfi's channel gain, ``RFI_SETTLE`` = 5
     - Mean +0.07%, rms 5.0% from channel to channel, mean square +0.39%
   * - Boxcar variance v, ``NOISE_SETTLE`` = 10
     - Mean -4.6% (the clip at 5 v), rms 4.7% from row to row
   * - Boxcar variance v, ``NOISE_SETTLE`` = 6
     - Mean -4.8%, rms 21.9% from row to row

These residuals come from ``test_settle.py`` (``make test-model``), which
runs the model's cleaner and boxcar on Gaussian noise.

Each injected pulse has a beam of its own. The highest S/N among the beam's
candidates is compared with the highest reference S/N over every level,
sweep and width, taken among the windows whose last input sample lies no more
than 64 samples before the pulse's end. A pulse is checked when its reference
S/N reaches 10. Zero-DM subtraction takes most of a wide pulse at a small
sweep, in the reference as in the model, so some wide pulses stay below it.

``test_snr_sweep_model`` (``make test-model``) checks the model on 40 pulses
in ten sets of four beams. There is one pulse for every pair of S/N 10, 15,
25 and 50 and width 1 to 256 input samples, and four more at S/N 15 and 25
and widths 2 to 16. Half of them start on a whole sample in every channel,
along the reference's rounded sweep, and the others arrive at a fractional
time with their power integrated over each sample. The sweeps reach every
level's range. Sixteen pulses end just after the settle spans, where the
windows that reach them are first searched, and the others at input sample
768. ``test_snr_sweep_block`` runs the same sets through the block with the
long top-level cases and requires the block's S/N of every beam to equal the
model's.

.. list-table:: Model S/N against the reference by width (``test_snr_sweep_model``)
   :header-rows: 1

   * - Width
     - Pulses checked
     - Worst error
   * - 1
     - 3
     - -33.5%
   * - 2
     - 4
     - -31.0%
   * - 4
     - 4
     - -18.5%
   * - 8
     - 5
     - -14.1%
   * - 16
     - 4
     - -8.7%
   * - 32
     - 3
     - -1.9%
   * - 64
     - 3
     - -1.6%, and one pulse without a candidate
   * - 128
     - 2
     - -2.5%
   * - 256
     - 1
     - +1.4%

The model misses the target on 15 of the 29 checked pulses, 14 of them at
widths 1 to 16 through the tracks (see *Error budget*), so
``test_snr_sweep_model`` is a strict expected failure on eight of its ten
sets. The fifteenth is the width-64 pulse of S/N 50 at sweep 240 in set 3.
Its beam triggers, but its cluster is still open when the record ends, so the
beam has no candidate to compare.

Error budget
~~~~~~~~~~~~

``test_snr_sources`` (``make test-model``) measures where the model's error
comes from. It injects one pulse for every pair of S/N 10, 15, 25 and 50 and
width 1, 2, 4, ..., 256 input samples, 36 pulses with seeds 23 to 58, at
sweeps of 20 to 240 samples that fall in the ranges of all three levels. The
record is 105 grains of 256 channels with D = 64, the settings are those of
the accuracy check, and the pulse ends at input sample 768. The test takes
the highest S/N of the searched windows whether or not it reaches
``CAND_THRESHOLD``, and 20 of the 36 pulses reach a reference S/N of 10. It
then leaves one source as built and makes every other one ideal. An ideal
source is its floating-point version. Ideal normalization divides the input
by its true mean and sigma with no 8-bit rounding. Ideal tracks are the
rounded ideal sweeps of the reference, and ideal counts are the exact valid
counts of each window. The ideal noise estimate is mean 0 and the expected
variance of a cleaned sample, which follows from the gain that nsp_rfi
applies to each channel in each grain. The ideal S/N is not rounded to the
code. The test fails unless the model's path gives the model's own S/N on two
pulses and the path with every source ideal gives the reference's S/N on
every pulse.

.. list-table:: Share of the 5% and measured error of each source alone
   :header-rows: 1
   :widths: 40 15 15 30

   * - Source
     - Share
     - Measured
     - Note
   * - Normalization and 8-bit samples of nsp_rfi
     - 2.0%
     - +1.7%
     - After its 32-grain settle span
   * - Running noise estimate
     - 1.0%
     - +0.9%
     - Lagged update, seeded variance
   * - Grain-resolved counts
     - 0.5%
     - 0.0%
     - No sample is missing in this test, and a dropout never raises an S/N
   * - Reciprocal square roots and the Q10.6 code
     - 0.3%
     - -0.1%
     -
   * - Quantized tracks of the transform
     - 1.0%
     - -24.2%
     - Misses its share, with the fitted ratios
   * - Total
     - 4.8%
     -
     -

The measured figure is the worst error among the pulses that reach a
reference S/N of 10, with only that source as built. Every source but the
tracks stays inside its share. With the tracks made ideal and every other
source as built, the worst error at reference S/N 10 and above is -2.2%.

The tracks alone stay within 5% from width 8 up but miss their share of 1.0%
up to width 32, and they miss the target at widths 1 to 4. The table gives, for
each width, the worst error of the pulses that reach a reference S/N of 10,
with every source as built, with the tracks as the only source, and with the
tracks alone under the f^-2 shares as ratios.

.. list-table:: Worst error by width (``test_snr_sources``)
   :header-rows: 1

   * - Width
     - Pulses
     - Model
     - Tracks alone
     - Tracks alone, f^-2 shares
   * - 1
     - 3
     - -23.7%
     - -22.5%
     - -24.2%
   * - 2
     - 3
     - -20.8%
     - -21.4%
     - -27.4%
   * - 4
     - 3
     - -24.1%
     - -24.2%
     - -25.6%
   * - 8
     - 3
     - -3.0%
     - -2.9%
     - -7.0%
   * - 16
     - 3
     - -4.3%
     - -4.5%
     - -5.7%
   * - 32
     - 2
     - -0.8%
     - -1.3%
     - -1.4%
   * - 64
     - 2
     - -1.9%
     - -0.7%
     - -2.7%
   * - 128
     - 1
     - +0.7%
     - -0.4%
     - -1.0%

The test also measures the tracks alone under two split rules that the
engines cannot run. In the first, every row of every subband takes its own
split, the share's or a sample either side, by the least squares of the fit,
which would need a split table per row in the plan. In the second, each
subband's time is referenced to its middle edge and each half's row and lag
are rounded separately, which would need a lag on both halves of every merge.
The table gives the tracks' error at widths 1 to 4 over all twelve pulses of
those widths, and the worst among the nine that reach a reference S/N of 10.

.. list-table:: Tracks alone at widths 1 to 4 by split rule (``test_snr_sources``)
   :header-rows: 1

   * - Split rule
     - Mean error
     - Worst error
     - Worst at S/N 10
   * - Fitted ratios (built)
     - -15.2%
     - -25.0%
     - -24.2%
   * - f^-2 shares
     - -15.1%
     - -27.4%
     - -27.4%
   * - Least squares per row
     - -13.5%
     - -26.5%
     - -26.3%
   * - Time referenced to the middle
     - -24.5%
     - -37.7%
     - -37.1%

The fitted ratios give the smallest worst error at widths 1 to 4 and keep
the plan format, so they are the plan's rule. A split per row would lower
the mean loss by 1.7 points and raise the worst loss, and the middle
reference loses more on every measure.

A level-L track deviates from the rounded ideal sweep by 0.4 to 0.6 level
samples rms about its mean (see *Track accuracy* in *Transform*), so a narrow
pulse loses the channels that land a sample off. At levels 1 and 2 a level
sample spans 2 or 4 input samples, and a pulse of 1 or 2 input samples falls
in one level sample or the next depending on where it lands in each channel,
which no split rule of the plan can follow. Of the twelve pulses of widths 1
to 4, the four at sweeps of 20 and 45 (level 0) lose 3.4% to 20.0% in the
model, and the eight at sweeps of 90 to 240 lose 2.6% to 25.1%. The target
therefore stays missed at widths 1 to 4 until the transform follows the ideal
sweeps more closely than whole level samples.

The pulse no longer pulls the estimate that measures it, because the
estimate is updated from the item just beyond the widest window. The model's
S/N with the estimate run on the same noise without the pulse equals its S/N
with the pulse on every one of the 36 pulses.

Gain schedule
-------------

The reciprocal square roots are computed once per row and item, ahead of the
row's samples, on four pipelined units that every width shares. Narrow widths
whose counts cover the same items share a root. Every width up to n_s takes
the count of a single item, so a level has 3 + L groups of narrow widths, and
each group needs the root of its aligned count and of the larger of its two
neighboring counts. With 1/sqrt(v) and the aligned counts of the three wide
widths, a row needs 10 + 2L roots. The four units take them in issue order,
four a cycle, so a row holds them for ceil((10 + 2L) / 4) cycles. Unit 0
takes 1/sqrt(v) in the row's first cycle, and every count root is multiplied
by it as it leaves its unit.

.. list-table:: Boxcar rate per row
   :header-rows: 1

   * - Level
     - Roots per row
     - Cycles of root issue
     - Cycles per row
   * - 0
     - 10
     - 3
     - 8
   * - 1
     - 12
     - 3
     - 4
   * - 2
     - 14
     - 4
     - 4

A row therefore takes max(n_s, ceil((10 + 2L) / 4)) cycles, one row-sample a
cycle at levels 0 and 1 and two cycles per row-sample at level 2. At the top
size this is 49,152 boxcar cycles per beam and grain period, 66% of its
75,000 cycles (``make budget``).

``test_boxcar[root_rate]`` (``make test``) runs four beams at every level in
work order with 300-cycle reads and the memory port throttled to 50%. It
takes each item's time as the gap between its end and the end of the item
before it, and adds up these times per level over every grain after the
first.

.. list-table:: Boxcar rate at 300-cycle reads and a 50% throttle, D = 64
   :header-rows: 1

   * - Level
     - Cycles per row
     - Cycles per row-sample
     - Target
   * - 0
     - 8.047
     - 1.006
     - 1.02 per row-sample
   * - 1
     - 4.031
     - 1.008
     - 4.1 per row
   * - 2
     - 3.875
     - 1.938
     - 4.1 per row

A level-2 item appears faster than its rows allow because its rows overlap
the end of the level-1 item before it, and that overlap is counted in the
level-1 item's gap.

An item's history reads start when its header enters the boxcar, and the
boxcar takes headers up to 256 row beats ahead of the search, so the read
latency is hidden whenever the boxcar is the slowest unit. With 300-cycle
reads, ``test_boxcar[sustained_level0]`` (``make test``) measures 1.0020
cycles per row-sample at level 0, of which 0.0020 is the one cycle that each
item spends on its header.

Eligibility
-----------

A window takes part in the search only when all of these hold:

* The input samples from the prime start through the window's last input
  sample number at least S + W, where S = dt 2^L is the row's sweep and
  W = w 2^L the width in input samples. When the beam's history began in
  PRIME, they number at least S + W + 8R, so that the window reads no sample
  that nsp_rfi cleaned in its settle span of R grains.
* The width passed the ``MIN_COUNT`` test for the item.
* The noise estimate has settled (see *Settling*).
* The window starts at or after the row's restart grain (see below).
* No sample, count or prefix that the window reads came back uncorrectable.

The entries that a window reads follow from *Boxcar reads per item* in
*External memory*. In the table, m = w / n_s is the window's length in
items, and the previous item is the one that the row's state record holds
at every level. A window that ends at the last sample
of the item reads neither the tail entry at lag m nor the count of the item
g - m, because its count is the aligned one.

.. list-table:: Entries a window reads
   :header-rows: 1
   :widths: 30 70

   * - Window
     - Entries read besides the current item and the record
   * - w < n_s
     - The previous item, unless the window ends at the item's last sample
   * - m = 1
     - The previous item, unless the window ends at the item's last sample
   * - m = 2
     - The previous item, and the tail entry at lag 2 unless the window ends
       at the item's last sample
   * - m >= 4, narrow
     - The ring entry at lag m, and the tail entry at lag m unless the
       window ends at the item's last sample
   * - Wide widths
     - The ring entry at lag m

Hits
----

For each row and level sample, the boxcar passes on at most one hit, for the
width with the highest S/N among the windows that take part and reach
``CAND_THRESHOLD``. On equal S/N the narrower width wins. A hit carries the
row, the level sample k within the item, the width index and the S/N
(``hit_beat_t``), behind the item header.

Lost prefix
-----------

The state record of a row holds a restart grain. When the state record reads
back uncorrectable, the row restarts its prefix sum and prefix count at 0
from the current item, reseeds mu and v from the registers, sets its restart
grain to the current item's grain and produces no hits in that item. From
then on, every window whose first level sample lies in an item before the
restart grain is not searched and is counted in ``CountMinCountMiss``. The
boxcar reports ``ErrPrefixRestart`` for the row in every item until no
window reaches back past the restart grain, 32 items at level 0, 64 at level
1 and 128 at level 2 after it, so the logged span covers the whole time in
which the row's wide windows were withheld. The record's own
``ErrUncorrectable`` event also covers the reseeded noise estimate (see *Boxcar
state errors* in *Errors, beam states and configuration*).

Without this rule the new prefix base would be compared with ring entries on
the old base, which gives S/N near 18 on pure noise for up to 32 grains.

The restart item also writes the lagged prefix as 0, and ring entries before
the restart grain read as 0, so the noise estimate takes no lagged item from
before the restart.

Clustering
----------

nsp_cluster groups the hits of each beam into events. A hit at level L, row
dt, level sample k of item g and width index i has these coordinates, all in
input samples:

.. list-table:: Hit coordinates
   :header-rows: 1

   * - Coordinate
     - Value
   * - Sweep
     - S = dt 2^L
   * - Time
     - T = 8g + (k + 1) 2^L - 1, the last input sample of the window
   * - Width
     - lambda = i + L, the log2 of the width in input samples

Each open cluster keeps a bounding box over the three coordinates, its peak
hit, its hit count (16 bits, saturating), whether it has triggered, and its
opening order. A hit matches a cluster when each coordinate lies inside the
box widened by the linking length of that coordinate (``LINK_SWEEP``,
``LINK_TIME`` and ``LINK_WIDTH``, the last in steps of lambda).

Each beam has 16 cluster slots. Hits are taken in work order, one per cycle.

* A hit that matches no open cluster opens one in the lowest free slot. With
  no free slot, the cluster with the earliest opening order is closed first
  and emitted with its forced mark set.
* A hit that matches one or more clusters joins them. They merge into the
  matching slot with the lowest index, whose box becomes the union, hit count
  the sum, opening order the earliest and peak the better of the peaks.
  Merged clusters have triggered if any part had.

The better of two hits is the one with the higher S/N, then the smaller
width code lambda, then the smaller sweep, then the earlier time, then the
lower level. A plan gives each level its own sweeps, but the unit does not
rely on it, so two hits of different levels with equal S/N, width code,
sweep and time go to the lower level. These rules order any two hits of a
beam, so the peak depends neither on timing nor on the order of merges.

A beam's progress at level L is 8g + 7 for the latest item at that level
whose hits have all been taken. A level that has had no item yet counts as
reached and does not hold the others back. After each item, every open
cluster of the beam whose latest time plus ``LINK_TIME`` is strictly less
than the smallest progress over the levels closes, because no later hit can
reach it.

A flush, and an epoch that no longer configures the beam, close its
clusters. An item with the flush flag also sets the progress of every level
that has had an item to 8g - 1, the end of the grain before the item's grain
g, so a progress stored before a pause stops counting at the beam's next
flush. Every search of a beam starts with a flush item (see *Work-item
header* in *Design*), so the level-0 hits of its first grain wait for that
grain's level-1 and level-2 items before they can close, however long the
beam was without items.

An item with the flush flag closes every open cluster of its beam with the
flushed mark, in slot order, before it takes any hit. At the first item of a
new epoch, every open cluster of a beam that the new epoch does not configure
closes with the flushed mark, in beam and slot order.

Candidates leave in this order:

#. At an item header, the clusters of beams that the new epoch drops, then
   the clusters that the flush flag closes.
#. During the item, a forced close at the hit that causes it.
#. After the item, the normal closes in slot order.

A closed cluster yields exactly one candidate, its peak, as a
``candidate_t``: beam, level, sweep, sample time and width index of the peak
(the width index i, which counts in the peak's level samples), its S/N, the
box in sweep and time, the hit count, the epoch of the item being processed
when the candidate leaves, and the forced and flushed marks.

The cluster tables are protected by SECDED. An error found in them is
reported with the beam and grain of the item being processed, the slot in
detail bits 3:0, the banks that had an error in bits 7:4 and the banks that
were uncorrectable in bits 11:8. A correctable error is corrected and
written back. An uncorrectable word loses the cluster of its slot. The slot
is freed without a candidate, and the ``ErrUncorrectable`` entry in the
error log is the record of the lost candidate. Later hits of the same event
open a new cluster, which can trigger again.

Times are 35-bit values, because the grain index has 32 bits, and they wrap
to 0 with the grain index. nsp_cluster compares two times by their
difference modulo 2^35 read as a signed number, in the match, the box
union, the peak order, the progress and the close. A cluster open across the
wrap therefore behaves like any other, and the earliest time of its box can
be above the latest.

The first time a cluster's peak reaches ``TRIGGER_THRESHOLD``, the cluster
sends a trigger event for that peak and is marked triggered. Merging never
sends a second trigger for a cluster that has already sent one. The trigger
stream carries ``trigger_event_t`` events. A trigger event has the kind
``TriggerHit`` and a ``candidate_t`` like a candidate. Its peak fields hold the
peak that reached the threshold, its box and hit count are those of the
cluster after the hit that fired it, its epoch is that of the hit's item, and
its forced and flushed marks are clear. nsp_cand builds the trigger record
from the peak fields alone. Ahead of every item's hits, nsp_cluster also sends
one event of the kind ``TriggerProgress`` with the item's beam and epoch and a
sample time of 8g, the item's first sample, and zero in every other field
(see *Trigger records*).

Candidate descriptors
---------------------

nsp_cand writes each candidate as a 64-byte descriptor to the host ring,
little-endian.

.. list-table:: Descriptor
   :header-rows: 1
   :widths: 10 10 80

   * - Offset
     - Bytes
     - Field
   * - 0
     - 4
     - Sequence number, counting every descriptor written since the ring was
       set up, from 0
   * - 4
     - 1
     - Type, 0 normal, 1 overflow
   * - 5
     - 1
     - Level
   * - 6
     - 2
     - Beam
   * - 8
     - 2
     - S/N, Q10.6
   * - 10
     - 1
     - Width index
   * - 11
     - 1
     - Bit 0 forced, bit 1 flushed, bits 5:4 epoch, others zero
   * - 12
     - 4
     - Sweep
   * - 16
     - 8
     - Sample time
   * - 24
     - 4
     - Lowest sweep of the box
   * - 28
     - 4
     - Highest sweep of the box
   * - 32
     - 8
     - Earliest time of the box
   * - 40
     - 8
     - Latest time of the box
   * - 48
     - 4
     - Hit count
   * - 52
     - 4
     - Lost candidates (overflow type only, otherwise 0)
   * - 56
     - 8
     - Zero

An overflow descriptor has every field zero except the sequence number, the
type and the lost count.

Host ring
---------

The ring is ``RING_SIZE`` slots of 64 bytes from ``RING_BASE``, and slot j
lies at RING_BASE + 64 j. Both indices run from 0 to RING_SIZE - 1 and wrap.
You write ``RING_READ_INDEX`` after you have consumed descriptors.
nsp_cand issues a descriptor to the next slot only while that slot plus one
differs from the read index, so at most RING_SIZE - 1 descriptors wait for
the host. Descriptors are written as single raw beats, without check bytes,
through the cand client's own write ID.

``RING_WRITE_INDEX`` is the first slot that has not been acknowledged with
OKAY. It advances over the longest run of acknowledged slots, so the host
never sees a slot whose write has not completed. A slot whose write returns
SLVERR or DECERR is written again, up to ``RING_RETRIES`` times. When its
last retry also fails, the ring is faulted. The fault bit of ``RING_STATUS``
is set, the ring-fault interrupt is raised, no further slot is issued, and the
write index stays at the failed slot until you set the ring up again. Each
error response is logged as ``ErrRingWrite`` against the candidate's beam
and grain, with bits 15:0 of the slot index as detail. A ring error never
quarantines a beam.

You set the ring up again by writing one to ``RING_STATUS``. Do this only
while the fault bit reads 1, because in a clear of a running ring the slots
acknowledged meanwhile advance the write index just before it returns to 0,
and you cannot tell which descriptors you have read. nsp_cand clears the
ring as follows:

#. It issues no new slot until every outstanding write has its response.
#. Acknowledged slots at the head retire as usual and advance the write
   index.
#. The first slot that is not acknowledged and every slot after it are given
   up. Each given-up candidate adds one to ``CountCandOverflow`` and to the
   pending lost count.
#. The write index, the next slot and the sequence number return to 0, and
   the fault bit clears.
#. Candidates still queued are then written from slot 0, after an overflow
   descriptor that carries the lost count.

After a ring fault, consume the descriptors below ``RING_WRITE_INDEX``,
change ``RING_BASE`` and ``RING_SIZE`` if you need to, write 0 to
``RING_READ_INDEX`` and then write one to ``RING_STATUS``. The ring is ready
again when the fault bit reads 0.

Overflow accounting
-------------------

A candidate that finds the candidate queue full, or the ring faulted, is
dropped. It adds one to ``CountCandOverflow`` and to a pending lost count,
and it is logged as ``ErrCandOverflow`` against its beam and grain with
detail 0. ``CountCandOverflow`` and ``CountTriggerOverflow`` are global
counters of the block, not counters per beam. When the ring can
take a descriptor again and the pending count is not 0, nsp_cand writes an
overflow descriptor carrying the count before the next normal descriptor and
clears the count. Every dropped candidate is therefore counted once.

Trigger records
---------------

A trigger event becomes a ``trigger_t`` record for the trigger port. The
table gives its fields from the top bit down, 131 bits in the full build and
121 in the reduced build. The peak is the cluster's peak when it reached the
trigger threshold.

.. list-table:: Trigger record
   :header-rows: 1
   :widths: 18 12 12 58

   * - Field
     - Bits, full build
     - Bits, reduced build
     - Value
   * - ``beam``
     - 8
     - 2
     - Beam of the peak
   * - ``level``
     - 2
     - 2
     - Level of the peak
   * - ``sweep``
     - 15
     - 13
     - Sweep of the peak
   * - ``sample_time``
     - 35
     - 35
     - Sample time of the peak
   * - ``width``
     - 4
     - 4
     - Width index of the peak
   * - ``snr``
     - 16
     - 16
     - S/N of the peak
   * - ``dump_start``
     - 35
     - 35
     - sample_time - sweep - ``DUMP_PRE``, modulo 2^35
   * - ``dump_length``
     - 16
     - 14
     - sweep + ``DUMP_PRE`` + ``DUMP_POST`` + 1, saturated at the largest
       value of the field

The dump window thus runs from the pulse's arrival at the top of the band,
less the margin, to the margin after its end at the bottom.

Each beam has a hold-off, which ends at the sample time of the beam's last
queued trigger plus ``TRIGGER_HOLDOFF``, modulo 2^35. A trigger is not sent,
and is counted in ``CountTriggerHoldoff``, when the end still counts and lies
after the trigger's sample time by 1 to 2^17 samples, their difference taken
modulo 2^35 as in *Clustering*. A hold-off therefore holds across the wrap of
the sample time. A hold-off starts only when a record enters the trigger
queue, so a trigger lost to a full queue starts none. A hold-off lasts the
``TRIGGER_HOLDOFF`` of the epoch of the record that starts it. A trigger that
passes the hold-off but finds the trigger queue full is counted in
``CountTriggerOverflow`` and logged as ``ErrTriggerOverflow`` against its
beam and grain with detail 0. Records leave in the order their events were
made, and ``CountTriggers`` counts the records sent.

An end stops counting once the search has passed it, however long the beam
stays quiet or off and however far forward jumps move the sample time. The
search's progress is the first sample time of the latest item that
nsp_cluster has taken, of any beam. nsp_cluster passes it to nsp_cand as a
progress event ahead of the item's trigger events. An end has been passed
when it lies 2^16 samples or more before the progress, or more than 2^18
samples after it, both taken modulo 2^35 and read as signed. Only a backward
jump or a move of half the wrap or more can place an end that far ahead.
Until the first progress event after initialization no end has been passed.

nsp_cand applies this rule in two places. Each trigger decision checks it
against the progress of its own place in the event order. A walk also drops
every passed end from the hold-off table, so that no end stays stored long
enough to read as unpassed again when the progress has moved on by half the
wrap. The walk checks one beam's end in every cycle in which no event enters
the hold-off pipeline, and takes a cycle from the event stream after 16
cycles without one, so it checks every beam at least once in 17 cycles per
beam that the build holds. A dropped end counts no more, so the moment of the
drop changes an outcome only when the progress moves back over the end again
before the walk has reached it. That needs a backward jump, or forward jumps
that add up to nearly a whole wrap, within that many cycles of the move that
passed the end.

The search's progress is a 35-bit sample time, so it measures a move only
modulo 2^35. A forward jump with a packet span of 16 or 32 that moves the
sample time by within 2^18 samples of a whole number of wraps, or a time in
which no beam has an item that is that close to a whole number of wraps,
looks like a small move. An end can then hold a beam's triggers off for up
to 2^17 samples more.

Trigger latency
---------------

A trigger must leave within 16 input sample intervals of the input sample
that ends the level sample completing its boxcar, at every level and with a
packet span of 8. *Budgets* estimates this latency for the work order at the
top size.
