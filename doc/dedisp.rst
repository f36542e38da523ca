Transient search (kfs_dedisp)
=============================

The transient search dedisperses the filterbank's output values over a grid
of trial dispersion measures, searches each dedispersed series with boxcars
of 1 to 128 samples and queues the best candidates for the host over APB.
One filterbank record is one time sample of the search. The unit sits beside
the filterbank and searches only while the filterbank runs with C of 16 or
more, so it sees at most N/32 output channels.

The search keeps its large storage in the filterbank accumulator. A
filterbank of N/32 channels or fewer uses only the first N/256 of the N/16
accumulator words, and the filterbank gives the search a port of lowest
priority into the rest (Filterbank note, Accumulator overlay). The
dedispersion buffers, the per-trial state and a store of two time samples of
values live there. The delay curve and the candidate queue are the only
arrays of the unit's own.

For each time sample the trials are processed in groups of 16 lanes. A group
walks the channels in delay order, sums the channels that share a delay and
adds each sum into the trial's buffer with one read-modify-write per buffer
word. After the walk each trial of the group updates its boxcar sums, its
baseline and its spread, and scores the sample that has just completed. The
best passing trial of the time sample is merged with the candidate held from
earlier samples, and the held candidate is pushed into the queue once H_c
time samples have passed without a better one. All arithmetic is integer,
with no divider, and the reference model computes the queue entries from this
note alone.

We write N = 2^LOG2_POINTS. V = N/(2C) is the number of output channels, S the
spectra per record and b the output bits, all as loaded by the filterbank.
Trials are numbered d = 0 to N_DM - 1 and output channels o = 0 to V - 1.

Structure
---------

``kfs_dedisp`` and ``kfs_dedisp_walk`` only connect their submodules. Every
register and gate of the unit sits in one of the other modules below, each
kept under about 600 lines.

=========================  ===============================================================
Module                     Contents
=========================  ===============================================================
``kfs_dedisp_run``         settings loaded at the restart mark, run state and
                           SEARCH_STATUS, the old run's beats after a restart, time
                           sample count and value-store slot, group sequencing of the
                           walk and the boxcar step
``kfs_dedisp_curve``       curve RAM and its table port, the curve scan and the admission
                           checks at a restart, initial state words
``kfs_dedisp_walk``        connects the walk frame and 16 walk lanes
``kfs_dedisp_walk_frame``  group control, curve and value streams, the delay pipeline up
                           to the coarse and fine sums, the read-modify-write queue, state
                           reads and port requests of the walk
``kfs_dedisp_walk_lane``   one trial lane: its delay, its constants from word A, the bin
                           of each channel and the run sums gathered per word
``kfs_dedisp_port``        request queues and arbitration onto the overlay port, staging
                           and writing of the value store, return of read data
``kfs_dedisp_boxcar``      per trial: history and state reads, running sums, baseline,
                           spread, scores, warm-up and state writes
``kfs_dedisp_select``      best trial of a time sample, merge with the held candidate,
                           first spectrum of each record, pushes
``kfs_dedisp_queue``       64 x 128 candidate array, head prefetch, level, pop and drop
=========================  ===============================================================

Ports
-----

===============================  =====  =======================  ===============================================
Port                             Dir    Type                     Use
===============================  =====  =======================  ===============================================
``clk``                          in     logic
``rst_n``                        in     logic                    asynchronous, active low
``cfg``                          in     ``kfs_cfg_t``            ``search_*`` and ``diode_*`` fields
``filterbank_dedisp_value``      in     ``kfs_fb_value_t``       value beats and run marks from the filterbank
``dedisp_filterbank_overlay``    out    ``kfs_overlay_req_t``    accumulator request
``filterbank_dedisp_overlay``    in     ``kfs_overlay_rsp_t``    grant and read data
``table_req``                    in     ``kfs_table_req_t``      table request broadcast by control
``dedisp_ctrl_table_rsp``        out    ``kfs_table_rsp_t``      answers for ``TABLE_SEARCH_CURVE``
``ctrl_dedisp_stopped``          in     logic                    the chain was stopped and idle in the cycle before
``ctrl_dedisp_curve_count``      in     logic [12:0]             SEARCH_CURVE_COUNT
``ctrl_dedisp_pop``              in     logic                    CANDIDATE_DATA3 is read in this access cycle
``dedisp_ctrl_head``             out    ``kfs_search_entry_t``   head entry, 0 when the queue is empty
``dedisp_ctrl_level``            out    logic [6:0]              entries in the queue
``dedisp_ctrl_candidate_event``  out    logic                    a push was accepted
``dedisp_ctrl_dropped_event``    out    logic                    a push found the queue full
``dedisp_ctrl_refused_event``    out    logic                    a restart refused the search
``dedisp_ctrl_searching``        out    logic                    SEARCH_STATUS.SEARCHING
``dedisp_ctrl_reason``           out    ``kfs_search_reason_e``  SEARCH_STATUS.REASON
===============================  =====  =======================  ===============================================

The unit has no busy output and does not enter ``chain_busy``, because its run
ends with the filterbank's and its last action falls inside the filterbank's
busy time (see Run end).

Configuration
-------------

The search fields are shadow registers and commit with the rest of
``kfs_cfg_t``. The unit loads them, the diode fields and
``ctrl_dedisp_curve_count`` in the cycle of the restart mark, one cycle after
the filterbank has loaded its fields. ``cfg`` still holds the same set in
that cycle, because an ARM that could change it is refused up to the end of
that cycle: COMMIT_PENDING stays set that long after a commit, and
START_LOADING after a start. Out-of-range values are clamped as below.

======================  ====================================  ========
Field                   Effective value                       Symbol
======================  ====================================  ========
``search_enable``       0 leaves the unit idle for the run
``search_groups``       1 for 0, 16 above 16                  G
``search_widths``       1 for 0, 8 above 8                    W
``search_shift``        0 to 15                               a
``search_hold``         0 to 255 time samples                 H_c
``search_k0``           0 to 2^24 - 1                         k_0
``search_dk``           0 to 2^16 - 1                         dk
``search_threshold``    value / 256                           T
======================  ====================================  ========

N_DM = 16G trials are searched, lane l of group g being trial d = 16g + l.
The boxcar widths are 2^k samples for k = 0 to W - 1.

Runs and time samples
---------------------

The search follows the filterbank's runs. A run begins at a restart, the
cycle E_r in which a restart frame_start is at the filterbank input (after a
start, or at a commit), and ends in the cycle E defined under Run end. The
filterbank reports both, and the close of each record, by marks on
``filterbank_dedisp_value`` one cycle after the event.

Record t (t = 0, 1, ...) of the run is time sample t of the search. Its
values y_t[o] arrive on value beats during the record's last spectrum. Let
c_t be the cycle in which the frame_end beat of that spectrum is at the
filterbank input. Then

* c_t = E_r + (t+1).S.N/8 - 1, and the close mark of record t is in cycle
  c_t + 1,
* the beat with ``record_end`` is in cycle c_t + 13 and carries F_t, the
  record's first spectrum number,
* records of a run are consecutive, so F_t = F_0 + t.S.

The unit ignores every value beat from the restart mark in cycle E_r + 1 to
cycle E_r + 12, because the old run may still send beats there. After a
commit that ends the old run in cycle E = E_r, its last record closes in
E - 1 and sends beats up to cycle E + 12. After a STOP or a broken frame the
restart comes after E, and the old run's last beat comes before E_r + 12.
Record 0 is the record of the first value beat with ``record_start`` from
cycle E_r + 13 on, and F_0 is taken from the first ``record_end`` beat after
that. Value beats before it are ignored. Each later record gives the unit its
F_t on its own ``record_end`` beat.

No beat of the new run falls in the ignored cycles. Values leave the
filterbank in words of eight output channels, and the first word of record 0
is complete 2C cycles into the record's last spectrum, so its
``record_start`` beat comes in cycle E_r + (S - 1).N/8 + 2C + 11. That is
E_r + 43 or later for C >= 16 at every LOG2_POINTS. The old run's beats do
need the window. At LOG2_POINTS 10 with C = 64 (V = 8) one word holds a whole
record, so the ``record_start`` beat of the last old record comes in E + 11.

The walk of record t begins in cycle c_t + 14. It ends when the boxcar step of
its last group has written its state words and the time sample's candidate P
has been selected, and it must end before cycle c_{t+1} + 1, the close mark of
the following record, where P is merged (see Candidates). A record whose
following record does not close in the run is not merged, so the run's last
record completes no output time.

Delays
------

The host loads a delay curve u(o), an unsigned 16-bit entry per output
channel, through the SEARCH_CURVE window, and writes the number of channels it
was loaded for into SEARCH_CURVE_COUNT. The host computes u from the sky
frequency of each channel, proportional to f^-2 - f_ref^-2, so an inverted
band needs nothing from the chip. The trial scales are

.. math::

   k_d = k_0 + d \cdot dk, \qquad d = 0 \ldots N_{DM} - 1

unsigned, 25 bits wide, and channel o of trial d lags by

.. math::

   \delta(o,d) = \left\lfloor \frac{k_d \cdot u(o) + 2^{15}}{2^{16}} \right\rfloor

samples (round half up). The host splits the scale between u and k as it
likes. A curve that spans only 256 steps leaves k eight bits of fraction.

u must be monotonic over o = 0 to V - 1. The curve is increasing when
u(V-1) >= u(0), otherwise decreasing, and both are allowed. Because each
delay delta(o,d) is monotonic in o in the same sense, the largest and smallest
delays of a trial come from the curve ends:

.. math::

   D_d = \max(\delta(0,d), \delta(V-1,d)), \qquad m_d = \min(\delta(0,d), \delta(V-1,d))

The walk order is o = 0 upwards for an increasing curve and o = V - 1
downwards for a decreasing one, so each lane sees its delays in increasing
order. The admission requires D_d <= 4,095 for every trial.

Dedispersed series
------------------

The series of trial d is

.. math::

   x_d[t] = \sum_{o=0}^{V-1} y_{t + \delta(o,d)}[o], \qquad t \ge t_{0,d} = -m_d

Output time t counts records of the run and refers to a channel with u = 0.
Its first value t_{0,d} = -m_d is the first output time whose terms all lie
in the run, because t + delta(o,d) >= t + m_d >= 0. Output time t is complete
once record t + D_d has been walked. A sample is at most V.(2^b - 1) <=
4,096 x 255 < 2^20, because each channel adds one value to each output time,
so the 25-bit bins cannot overflow, even in partial sums.

The series is formed by accumulation. The walk of record t_in adds channel o
into output time t_in - delta(o,d) of each trial. The channels with delay
m_d open output time t_in - m_d by a write, and all others add. An add into an
output time below t_{0,d} is skipped, because that bin was never opened in
the run. Output time t completes in the walk of t_in = t + D_d, so a trial
completes its first sample in the walk of t_in = D_d - m_d, and no earlier
output time is ever completed or scored.

The run control counts t_in in 16 bits and holds it at 65,535 once it gets
there, which takes 65,536 records (about 2.8 s at full size with S = 1). The
count is used only by the skip and completion tests, which compare it with
delta(o,d) - m_d and D_d - m_d. Both are at most 4,095, so from t_in = 4,095
on no add is skipped and every trial completes a sample, exactly as with an
unbounded count. A copy that saturates at any value of 4,095 or more gives the
same results. The ring pointer and the spectrum numbers do not use t_in.

Buffer
------

Each trial owns a ring of B_d bins of 25 bits. Output time t lives in bin

.. math::

   j = (t + m_d) \bmod B_d

so the walk of t_in opens bin t_in mod B_d. We keep the ring pointer p_d =
t_in mod B_d in the trial's state. It is advanced by one after each time
sample and set to 0 when it reaches B_d, so no division is needed. Channel o
adds into bin p_d - (delta(o,d) - m_d), plus B_d when that is negative. The
ring size is

.. math::

   B_d = 8 \left\lceil \frac{D_d - m_d + E_W}{8} \right\rceil, \qquad E_W = \max(2^{W-1} + 1,\ 8)

The walk of t_in writes output times t_in - D_d to t_in - m_d, and the boxcars
after it read back to t_in - D_d - 2^(W-1). These D_d - m_d + 2^(W-1) + 1
output times are all needed at once, and B_d is at least as large, so they
fall into distinct bins. The opening write of t_in - m_d therefore overwrites
the bin of t_in - m_d - B_d, which lies below t_in - D_d - 2^(W-1) and is not
read again. In particular it cannot meet the boxcar read of
t_in - D_d - 2^(W-1) in the same walk, which is why B_d carries one bin more
than D_d - m_d + 2^(W-1).

E_W is at least 8 so that the ring holds at least 7 bins outside the walk's
span of D_d - m_d + 1 bins. A walk runs down from bin p_d, and one that wraps
continues from the top of the ring, so it ends in a higher word than the one
it began in. The 7 spare bins keep its last bin out of its first word, so no
walk visits a word twice in one time sample. With 6 spare bins a walk that
begins at the bottom bin of a word would end in the same word. This matters
only for W of 3 or less.

Bins are packed 8 to a 200-bit word. Bin j of trial d sits in word
base_d + floor(j/8), bits 25(j mod 8) to 25(j mod 8) + 24. B_d is a multiple
of 8, so each ring starts on a word boundary and the ring wrap is a word
boundary.

Value store
~~~~~~~~~~~

The values of two records are kept while the next one arrives. Record t uses
slot t mod 2. With Q = ceil(V/25), channel o of slot s is in word
R_0 + s.Q + floor(o/25), bits 8(o mod 25) to 8(o mod 25) + 7, where
R_0 = N/256 is the first word of the search region. Values are b bits,
zero-extended to 8. Fields past channel V - 1 in the last word are written as
0. V is N/32, N/64 or N/128 for the admitted C, so Q comes from a table of
three constants per build.

State words
~~~~~~~~~~~

Each trial keeps two state words in the region. The state would take
N_DM x 400 bits as an array of its own, 102,400 bits at N_DM = 256, which is
close to all the SRAM the limit leaves after the curve and the queue. In the
overlay it costs two words of the region per trial and W + 5 port cycles per
trial and time sample, which the admission counts. Word A is read by the walk
and by the boxcar, word B by the boxcar only.

=======  =========  ==========  ===================================================
Word     Bits       Field       Contents
=======  =========  ==========  ===================================================
A        [12:0]     base        first word of the ring, absolute accumulator address
A        [22:13]    ring words  B_d/8
A        [35:23]    pointer     p_d, bin opened by the walk of this time sample
A        [47:36]    D           D_d
A        [59:48]    m           m_d
A        [75:60]    count       completed samples of the run, saturating at 65,535
A        [103:76]   mu          baseline, 8 fraction bits
A        [131:104]  sigma       spread, 8 fraction bits
A        [199:132]              0
B        [20:0]     R_1         running sum of width 2
B        [42:21]    R_2
B        [65:43]    R_3
B        [89:66]    R_4
B        [114:90]   R_5
B        [140:115]  R_6
B        [167:141]  R_7         running sum of width 128
B        [199:168]              0
=======  =========  ==========  ===================================================

The constants base, ring words, D and m are computed once by the admission,
which writes word A of every admitted trial with pointer, count, mu and sigma
at 0. Word B is not initialized, because the boxcar takes its running sums as
0 while the count is 0.

Region map
~~~~~~~~~~

=========================================  ===========================================
Words                                      Use
=========================================  ===========================================
0 to N/256 - 1                             filterbank time sums
R_0 to R_0 + Q - 1                         value store, slot 0
R_0 + Q to R_0 + 2Q - 1                    value store, slot 1
R_0 + 2Q + 2d, R_0 + 2Q + 2d + 1           state words A and B of trial d
base_0 = R_0 + 2Q + 2N_DM                  ring of trial 0
base_{d+1} = base_d + B_d/8                ring of trial d + 1
base_{N_DM} to N/16 - 1                    unused
=========================================  ===========================================

The search fits when base_{N_DM} <= N/16, that is

.. math::

   2Q + 2N_{DM} + \sum_d B_d / 8 \;\le\; \frac{15N}{256}

Walk
----

The walk of record t_in handles the groups in order g = 0 to G - 1. For each
group it reads word A of the 16 lanes, then streams the V channels in walk
order, one channel per cycle, to all lanes at once. Each channel brings u(o)
from the curve RAM and y_{t_in}[o] from the value store, where one word read
gives 25 channels.

Each lane computes delta = delta(o,d) by multiplication. The 16 lanes may
share one product as k_d.u = k_{16g}.u + l.(dk.u). A lane then

* skips the channel when t_in < delta - m_d (output time below t_{0,d}),
* otherwise assigns it to bin j = p_d - (delta - m_d), plus B_d if negative,
  in mode open when delta = m_d and add otherwise,
* sums consecutive channels of equal delay into one run sum,
* gathers the runs whose bins lie in one word and issues one read-modify-write
  of that word when the walk leaves it.

The read-modify-write reads the word, writes the run sum into each open
field, adds the run sum to each add field, keeps the other fields and writes
the word back. Delays rise along the walk, so bins fall, and the walk leaves
each word once. The lane's span of D_d - m_d + 1 bins starts anywhere in a
word, so the lane makes at most

.. math::

   n_d = \left\lfloor \frac{D_d - m_d}{8} \right\rfloor + 2

read-modify-writes per time sample, two port cycles each. A ring wrap falls on
a word boundary and does not raise the count. Skipped channels only lower it.

Boxcar search
-------------

After the last write of its walk has been granted, each trial of the group
goes through the boxcar step in trial order. It reads words A and B and, when
the trial completes a sample in this time sample (t_in >= D_d - m_d), the W
bins of x_d[t] and x_d[t - 2^k] for k = 1 to W - 1, with t = t_in - D_d. The
step writes words A and B back. A trial that completes nothing only advances
its pointer.

Let n be the count of word A, the number of samples of the trial completed
earlier in the run, so n = t + m_d up to its saturation. For the completed
sample x = x_d[t]:

.. math::

   h_k = \begin{cases} x_d[t - 2^k] & n \ge 2^k \\ 0 & n < 2^k \end{cases}
   \qquad
   R_k \leftarrow (n = 0\ ?\ 0 : R_k) + x - h_k, \quad k = 1 \ldots W-1

so samples before t_{0,d} count as zero and no stale bin enters a running
sum. The boxcar sums are B_0 = x and B_k = R_k after the update, the sum of
x_d[t - i] for i = 0 to 2^k - 1.

Scores use mu and sigma from before this sample's update. With mu and sigma in
units of 2^-8:

.. math::

   e_k = 2^8 B_k - 2^k \mu, \qquad
   s_k = \max\left(0,\ \left\lfloor \frac{e_k \cdot r_k}{2^{15}} \right\rfloor\right)

The trial's best width k* is the smallest k with the largest s_k, and
s = s_{k*}. The sample passes when

.. math::

   n \ge 2^a + 2^{W-1} \quad\text{and}\quad 2^8 s > T_{reg} \cdot \sigma

where T_reg is the 16-bit SEARCH_THRESHOLD value, T = T_reg/256. A negative
score is clamped to 0 and does not pass. With sigma = 0 any positive score
passes. The count condition is the warm-up, 2^a samples for the baseline
and 2^(W-1) for the longest boxcar.

================  ===============================  ===================
k                 r_k = round(2^15.2^(-k/2))       s_k below
================  ===============================  ===================
0                 32,768                           2^28
1                 23,170                           379,617,280
2                 16,384                           2^29
3                 11,585                           759,234,560
4                 8,192                            2^30
5                 5,793                            1,518,600,192
6                 4,096                            2^31
7                 2,896                            3,036,676,096
================  ===============================  ===================

The last column bounds s_k from B_k < 2^(20+k), so s fits 32 unsigned bits.

Then the state is updated, with X = 2^8.x. For n = 0, mu becomes X and sigma
0. For n >= 1, with mu and sigma the old values,

.. math::

   \mu \leftarrow \mu + \rho\left(X - \mu,\ \min(a, \lfloor \log_2 (n+1) \rfloor)\right), \qquad
   \sigma \leftarrow \sigma + \rho\left(|X - \mu| - \sigma,\ \min(a, \lfloor \log_2 n \rfloor)\right)

.. math::

   \rho(v, 0) = v, \qquad \rho(v, h) = \left\lfloor \frac{v + 2^{h-1}}{2^h} \right\rfloor \ (h > 0)

and n rises by one, saturating at 65,535. While the shift is below a it grows
by one each time n + 1 (for mu) or n (for sigma) reaches a power of two. mu
therefore takes shift a from n = 2^a - 1 and sigma from n = 2^a, and both are
exponential averages with shift a from then on. The early values approximate
the mean of the samples so far with uneven weights, and they are not exact
running means. The warm-up still ends with settled values, whereas an average
loaded from 0 would read about 63% of its final value after 2^a samples. Each
update lies between the old value and the new term, so mu and sigma stay below
2^28.
sigma is the mean absolute deviation, about 0.8 of the standard deviation for
Gaussian noise, which the host allows for in T.

================  ==========  =====================
Quantity          Bits        Format
================  ==========  =====================
x, h_k            20          unsigned
R_k               20 + k      unsigned
mu, sigma         28          unsigned, 8 fraction
e_k               29 + k      two's complement
s_k, s            32          unsigned, units 2^-8
T_reg             16          unsigned, 8 fraction
================  ==========  =====================

Candidates
----------

Selection. For time sample t_in, among the trials that completed a sample and
passed, the unit keeps the one with the largest s/sigma. Trial A is better
than trial B when

.. math::

   s_A \cdot \sigma_B > s_B \cdot \sigma_A

compared as 60-bit products. Trials are taken in increasing d and a later
trial replaces the kept one only when it is better, so ties go to the lower
trial. A score with sigma = 0 beats any score with sigma > 0, and two such
scores tie. The kept trial gives the sample's candidate P with its trial d,
width k*, s, sigma from before this sample's update and spectrum number

.. math::

   \text{spectrum} = \left(F_{t_{in}} - S \cdot (D_d + 2^{k^*} - 1)\right) \bmod 2^{48}

which is F_0 + S.(t - 2^k* + 1). It is the first spectrum of the record in
which a channel with u = 0 would see the boxcar's first sample, and it can lie
before the run when m_d > 0.

Merge. The unit holds at most one candidate H with a merged count m and a
quiet count q. The result of time sample t_in is merged in cycle
c_{t_in+1} + 1, the close mark of the following record, in these steps:

1. If H is held and P is better than H (the same cross multiplication), H
   takes P's fields, m rises by one and q becomes 0.
2. Otherwise, if H is held, m rises by one when P exists, and q rises by one.
3. Otherwise, if P exists, H becomes P with m = 1 and q = 0.
4. If H is held and q = H_c, H is pushed in the next cycle and no candidate is
   held after that.

m saturates at 255. With H_c = 0 each passing time sample is pushed on its
own. A run end pushes H in cycle E + 2 (see Run end).

Entry. The 128-bit entry is ``kfs_search_entry_t``. The host reads it as four
words, and reading word 3 pops it.

======  =======  ===========  ===============================================
Word    Bits     Field        Value
======  =======  ===========  ===============================================
0       [31:0]   spectrum     spectrum number, bits [31:0]
1       [15:0]   spectrum     bits [47:32]
1       [23:16]  trial        d
1       [31:24]  merged       m, time samples merged, saturating at 255
2       [31:0]   score        s, units 2^-8
3       [27:0]   sigma        sigma of the trial, units 2^-8
3       [30:28]  width        k*, the boxcar is 2^k* samples
3       [31]                  0
======  =======  ===========  ===============================================

Candidate queue
---------------

The queue holds 64 entries in a kfs_ram_1r1w array of 64 x 128 bits. The flow
maps arrays of more than 4,096 bits to macros, and the 1R1W form lets a push
and the refill of the head meet in one cycle. The queue cannot sit in the
overlay, because a read after a pop has no wait state. The head and the
entries behind it are prefetched into flops, enough to cover the RAM read
latency, so the host can pop on consecutive APB accesses.

* A push in cycle p is accepted when the level is below 64, or when a pop
  falls in the same cycle. CANDIDATE_LEVEL counts the entry from cycle p + 1,
  and a push into an empty queue is the head from cycle p + 1. An accepted
  push raises ``dedisp_ctrl_candidate_event`` in cycle p.
* A push into a full queue without a pop is dropped, raises
  ``dedisp_ctrl_dropped_event`` in cycle p, and leaves the queue unchanged.
  The queue never overwrites.
* A read of CANDIDATE_DATA3 with access cycle a and a level of 1 or more pops
  the head at the end of cycle a. It returns word 3 of the old head, and the
  next entry is the head from cycle a + 1.
* A pop and a push in the same cycle act as the pop followed by the push. A
  full queue stays full and drops nothing.
* Reads of CANDIDATE_DATA0 to 3 with an empty queue return 0, and a read of
  CANDIDATE_DATA3 then pops nothing. A push in that cycle is accepted and is
  not seen by the read.

The host reads CANDIDATE_LEVEL first and reads an entry, CANDIDATE_DATA0 to
CANDIDATE_DATA3 in that order, only while the level it read is 1 or more
(Interface note, Transient search). Only a pop removes the head, so the head
cannot change before the host's own CANDIDATE_DATA3 read and the four words
come from one entry. The head is not latched at the CANDIDATE_DATA0 read.

Reset empties the queue. Stops and restarts keep it for the host.

Admission
---------

At each restart with ``search_enable`` = 1 the unit checks the run before it
searches anything. The checks and the reason codes of SEARCH_STATUS are:

====  ==============  ========================================================================
Code  Name            The search is refused unless
====  ==============  ========================================================================
1     FILTERBANK      the loaded ``fb_enable`` is 1 and c >= 4 (C >= 16)
2     CHANNELS        V equals SEARCH_CURVE_COUNT
3     CURVE           u(0) to u(V-1) is non-decreasing when u(V-1) >= u(0), else non-increasing
4     DIODE           the diode does not switch: not ``diode_enable`` = 1 with
                      ``diode_period`` > 0 and 0 < ``diode_on`` < ``diode_period``
5     DELAY           D_d <= 4,095 for every trial
6     FIT             2Q + 2N_DM + sum of B_d/8 <= 15N/256
7     RATE            16(X + 2) <= 15(S.N/8 - 14), with X as below
====  ==============  ========================================================================

The reason reported is the first failing check in this order. A refused run
raises ``dedisp_ctrl_refused_event`` once, sets SEARCH_STATUS.REFUSED with
its reason, searches nothing and makes no overlay request after its verdict.
The filterbank runs on alone until the next restart. An admitted run sets
SEARCH_STATUS.SEARCHING and is not partly searched, and no time sample of it
is skipped.

Status. SEARCH_STATUS is cleared at every restart mark and set only by a
verdict:

* a restart mark in cycle r clears SEARCHING, REFUSED and REASON from cycle
  r + 1,
* a verdict in cycle v sets SEARCHING, or REFUSED with REASON, from cycle
  v + 1,
* the run_end mark in cycle E + 1 clears SEARCHING from cycle E + 2, while
  REFUSED and REASON hold until the next restart mark.

A run that ends before its verdict abandons the admission at its run_end mark,
and a verdict is never reached in that cycle or later. Such a run raises no
event, and SEARCH_STATUS reads 0 from the cycle after its restart mark to the
next run's verdict. At a commit both marks fall in E + 1, so all three fields
read 0 from E + 2 until the new run's verdict. A run with
``search_enable`` = 0 has no verdict and reads 0 throughout.

The diode check uses the committed diode fields, because the steps of a
switching diode read as pulses in all trials. A diode that stays on or off
is allowed.

Timing. The curve can change only while the chain is stopped and idle, but V
can change at a commit, so the monotonic check is a scan of u(0) to u(V-1)
after each restart. The scan reads the curve RAM on alternate cycles, two
entries at a time, and takes about V cycles. The per-trial checks run in
parallel, one trial per cycle from the curve ends. The verdict is reached by
cycle E_r + V + N_DM + 32, and an admitting verdict is followed by the writes
of word A of each trial, which are granted by E_r + V + 2N_DM + 64. The walk
of record 0 begins in cycle c_0 + 14 >= E_r + N/8 + 13. V is at most N/32, and
the fit bounds N_DM by 5N/256 because a trial takes at least three words, so
the state is ready in time at all LOG2_POINTS from 10 to 17.

The first values of a run can arrive before the verdict, about 2C + 13 cycles
after E_r at S = 1. The unit therefore stages and writes the value store
before the verdict, from the run's first ``record_start`` beat (see Runs and
time samples), when ``search_enable`` is 1 and check 1 passes. It stops these
writes at a refusal, and with ``search_enable`` = 0 or a failed check 1 it
writes nothing. The writes stay in the value-store words, which no unit reads
in a refused run.

Rate. For each time sample the search asks the overlay port for

* Q value reads per group, and Q value writes for the record that arrives,
* 2n_d port cycles for the read-modify-writes of trial d,
* W + 5 port cycles of boxcar and state per trial (word A read by the walk,
  words A and B read and written by the boxcar, W bin reads),

and spends V channel steps per group. With 32 fixed cycles per group and 64
per time sample for pipeline latencies and the last value word of the record,

.. math::

   X = G\,(V + 32) + \sum_{d} \left(2 n_d + W + 5\right) + (G + 1)\,Q + 64

The design meets the rule of Overlay port use below, so each cycle of a walk
is a channel step, a granted search request, a filterbank access or one of
the fixed cycles. With C >= 16 the filterbank takes at most one read and one
write of the accumulator in any 32 consecutive cycles, so a walk of T cycles
loses at most 2 ceil(T/32) <= T/16 + 2 of them, and

.. math::

   T \le X + \frac{T}{16} + 2 \quad\Rightarrow\quad T \le \frac{16\,(X + 2)}{15}

The walk of record t begins in cycle c_t + 14. When the rate check holds, T is
at most S.N/8 - 14, so the walk ends by cycle c_{t+1} - 1, before the close
mark of record t + 1 at which it is merged. At S = 1 the next record starts
a few cycles after the previous one ends, which is why the deadline is the end
of the next record and not its start.

Reference configuration. At full size, with V = 4,096 (C = 16), S = 2, b = 8,
N_DM = 64 (G = 4), W = 8, a curve from u = 0 at one band edge to 65,535 at the
other, k_0 = 0 and dk = 13, the delays are D_d = 13d (0 to 819) and m_d = 0.

=====================================  =========================================
Quantity                               Value
=====================================  =========================================
Q                                      164
value store, state, rings              328 + 128 + 4,336 = 4,792 words of 7,680
sum of n_d                             3,376
sum of 2n_d + W + 5                    7,584
X                                      16,512 + 7,584 + 820 + 64 = 24,980
16(X + 2)                              399,712
15(S.N/8 - 14)                         491,310
walk bound 16(X + 2)/15                26,648 cycles of 32,754
=====================================  =========================================

The reference configuration is admitted. The same search at S = 1 has a
budget of 245,550 and is refused (RATE).

Run end
-------

The run ends in cycle E, the first cycle with one of these events at the
filterbank input, or at a reset:

* a restart frame_start while the input valid was high in the cycle before
  (a commit, E = E_r),
* the input valid low after a cycle with it high (the end of a run after a
  STOP, or a broken frame, which the filterbank later aborts).

Without a reset E is the cycle after the frame_end beat of the run's
last spectrum, or the first cycle of a broken frame without valid. The
filterbank grants no search request in cycle E. The unit sees the run_end
mark in cycle E + 1, and from then on:

* in cycle E + 1 it abandons the walk in progress and its time sample, the
  admission in progress, the queued port requests and the reads in flight,
* in cycle E + 2 it pushes the held candidate H, if there is one,
* it makes no overlay request in E + 1 or E + 2, and after a STOP or a broken
  frame none until the next restart mark.

When the run ends right after the last spectrum of a record, as every STOP
or commit does at S = 1, the close mark of that record falls in E itself. Its
merge is the last of the run and counts in full (Candidates, steps 1 to 4),
and a push that step 4 calls for goes out in E + 1. The push in E + 2 then
finds H only if step 4 kept it, so the two pushes never meet in one cycle.

At a commit the run_end and restart marks both fall in E + 1. The old run's H
is kept through the restart mark and pushed in E + 2, while the new run loads
its settings in E + 1 and starts its admission. The admission reads only the
curve RAM, and the new run's first ``record_start`` beat comes later, so
neither run requests the overlay port in E + 1 or E + 2. The scan's first
curve read keeps the alternate-cycle rule of the curve RAM with the last read
of the abandoned walk. A commit restarts the search even when it changes no
search field: buffers, baselines and warm-up begin again at the restart
spectrum, so no output time mixes parameter sets or spans a restart.

A granted write is performed in its grant cycle, so the last write of the
search is complete by the end of cycle E - 1. The filterbank's first access
of the next run comes no earlier than five cycles after its restart
frame_start, and it never reads a word that it has not written in the same
record, so no search data reaches a filterbank record even when the restart
brings C below 16.

E is no later than the filterbank's end of work. ``filterbank_busy`` stays
high to cycle E + 7 at least, because the last beat of a complete frame
reaches the filterbank's r3 stage in E + 7 and a broken frame holds the busy
through its abort delay. The push in E + 2 thus falls inside the filterbank's
busy time. CHAIN_BUSY therefore covers all actions of the search, the search
is not busy after the filterbank, and the drain and start bounds of the
Interface note do not change. Once the chain is idle nothing of the search
runs, so the host may write the curve at once.

Overlay port use
----------------

The grant rule is the filterbank's (Filterbank note, Accumulator overlay). A
request is granted or not in the cycle it is made, a granted write takes
effect in that cycle, and the data of a granted read comes three cycles later
with ``rdata_valid``. An ungranted request is not remembered and may be changed.
The unit keeps these rules:

* Requests address only the search region, words N/256 to N/16 - 1.
* A run requests only from cycle E_r + 9, the eighth cycle after its restart
  mark, to its cycle E, so no request falls in the cycle of a restart or
  run_end mark or in the cycle after it. Before an admitting verdict the run
  makes value-store writes only, and only when ``search_enable`` is 1 and
  check 1 passes. After a refusal it makes none.
* A read does not overtake a write to the same word. The walk writes each word
  once per time sample, the boxcar of a trial reads its ring only after the
  last write of the trial's walk has been granted, and the walk reads a value
  word only after its write has been granted.
* Value-store writes come before the other search requests, so the staging
  of 25 values cannot overflow.
* The walk stalls only while the port is busy. In each cycle of a walk at
  least one of these holds: a channel step of the group, a grant to the
  search, a filterbank access, or one of the 32 fixed cycles of the group or
  64 of the time sample. The boxcar step of a group may overlap the walk of
  the next group.

The rate check counts on the last rule. The checker asserts the rule itself,
as a count of the cycles of each walk that carry none of a channel step, a
grant to the search and a filterbank access, and it asserts the walk deadline
that follows from it.

The old run still writes the accumulator up to E_r + 8, nine cycles after the
beat that completes its last word, and at C below 16 that word may lie in the
search region. Starting at E_r + 9 puts every such write before the first
search write of the new run, and the search reads only words that it has
written in the run (see Reset), so no old write reaches the search. The unit
keeps the rule without a gate, because its first request of a run is either a
value-store write after the old run's last value beat, which comes by
E_r + 12, or a word A write after the verdict, which follows a pass over at
least 16 trials.

Delay curve table
-----------------

The curve sits in a RAM of N/64 words of two 16-bit entries (entry o in word
floor(o/2), bits 16(o mod 2) upwards). The search reads it on alternate
cycles at most and leaves the others to the table port. Entry o serves output
channel o.

=========  ======  ================================================
Bits       Field   Meaning
=========  ======  ================================================
[15:0]     u       delay curve entry, unsigned
[31:16]            ignored on write, 0 on read
=========  ======  ================================================

The window is SEARCH_CURVE with table id ``TABLE_SEARCH_CURVE``, index o from
0 to N/32 - 1. A request is seen in its first valid cycle r and answered with
a ``done`` pulse in cycle r + 1 if it is refused, r + 5 for a read and r + 6
for a write. The curve RAM serves the search first. The read of the word and
the write back can each wait one cycle for it, so a read is answered by r + 6
and a write by r + 8. The unit ignores ``table_req`` in the cycle of its
``done`` pulse, and control must drop ``valid`` in the cycle after it.

* A read returns the entry and is served at any time.
* A write is refused (``error`` = 1, curve unchanged) unless
  ``ctrl_dedisp_stopped`` is high in cycle r, that is, unless the chain was
  stopped and idle in the access cycle (Interface note, Transient search).
* An index of N/32 or more is refused for reads and writes.

A write reads the word and writes it back with one entry changed, because the
RAM has no write mask.

Memory
------

=============  ========================  ==============  ==============
Array          Words x bits              Type            Bits, full size
=============  ========================  ==============  ==============
curve          N/64 x 32                 kfs_ram_sp      65,536
queue          64 x 128                  kfs_ram_1r1w    8,192
overlay        accumulator words N/256   filterbank RAM  0
               to N/16 - 1
=============  ========================  ==============  ==============

make synth must count both arrays. With the 43,815,040 bits that the
Synthesis note reports for the design without the search, the total is
43,888,768 bits, under the limit of 44,000,000. The overlay adds no bits.

Sizes
-----

=====================================  ==============  ==============  ================
Quantity                               LOG2_POINTS 12  LOG2_POINTS 13  LOG2_POINTS 17
=====================================  ==============  ==============  ================
cycles per spectrum, N/8               512             1,024           16,384
largest V, N/32                        128             256             4,096
Q at that V                            6               11              164
search region                          words 16 to     words 32 to     words 512 to
                                       255 (240)       511 (480)       8,191 (7,680)
rate budget 15(S.N/8 - 14), S = 1      7,470           15,150          245,550
rate budget at S = 2                   15,150          30,510          491,310
rate budget at S = 3                   22,830          45,870          737,070
=====================================  ==============  ==============  ================

The heaviest admitted loads at the test sizes are below, for V = N/32, a curve
from 0 to 65,535 and k_0 = 0, so m_d = 0. They come from a sweep of N_DM, W
and dk through the DELAY, FIT and RATE checks. Where loads tie, the table
takes the largest W with dk above 0.

==========================  ==============  ==============  ==============  ==============
Quantity                    12, S = 1       12, S = 2       13, S = 1       13, S = 2
==========================  ==============  ==============  ==============  ==============
N_DM, W, dk                 16, 4, 1        32, 4, 1        16, 3, 13       48, 5, 1
delays                      0 to 15         0 to 31         0 to 195        0 to 47
words used                  84 of 240       188 of 240      272 of 480      382 of 480
X                           460             914             942             1,884
16(X + 2)                   7,392 of 7,470  14,656 of       15,104 of       30,176 of
                                            15,150          15,150          30,510
walk bound 16(X + 2)/15     493 of 498      978 of 1,010    1,007 of 1,010  2,012 of 2,034
==========================  ==============  ==============  ==============  ==============

The walk bound is compared with S.N/8 - 14, the longest walk that ends before
its deadline. A search can fit and still be refused by the rate check. With
N_DM = 64, W = 1 and dk = 0 at S = 2 the search takes 204 of 240 words at
LOG2_POINTS 12, with 16(X + 2) = 22,016 against 15,150, and 214 of 480 words
at 13, with 30,608 against 30,510. No search with N_DM of 64 or more is
admitted at S = 2 at either size.

At LOG2_POINTS 12 no search with W = 8 fits, because 16 rings of at least 17
words already exceed the region. At 13 the widest W = 8 search that fits has
N_DM = 16 and dk = 10 (delays 0 to 150, 470 of 480 words).

Reset
-----

A reset ends the search at once. Port requests, reads in flight, the held
candidate and the queue are dropped without a push, an event or a count.
SEARCH_STATUS reads 0. The curve RAM keeps its contents, which are undefined
after power-up until the host loads them, and SEARCH_CURVE_COUNT is 0, so the
search is refused (CHANNELS) until the host writes it. No overlay word is
used before the search writes it in the same run. Bins are opened by a write,
word A by the admission, the value store by the arriving record, and word B
is ignored while the count is 0, so stale RAM contents cannot reach a
candidate.

The walk frame (``kfs_dedisp_walk_frame``) takes the reset through a local
``kfs_rst_sync``, so its flops are reset at once but released two cycles
after the rest of the unit. This keeps the reset fanout of its layout piece
within the recovery check. The frame misses nothing in those two cycles,
because a group start needs a restart mark, an admitting verdict and a
record end first, the port and the curve RAM return data only for the
frame's own requests, and a run_end mark would find the frame idle anyway.

Checker
-------

``kfs_dedisp_checker`` is bound to the unit, and the overlay rules that need
the datapath's accesses sit in ``kfs_filterbank_checker``. The concurrent
assertions are:

* the overlay takes no filterbank cycle: no grant falls in a cycle with a
  datapath read or write of the accumulator,
* each grant addresses a word from N/256 to N/16 - 1, and none comes while
  the loaded C is below 16 or ``fb_enable`` is 0, or in a cycle E,
* the search makes no request in the cycle of a restart or run_end mark or
  in the cycle after it, none before E_r + 9, none from a run_end mark to the
  next restart mark, none but value-store writes before an admitting
  verdict, and none in a run with ``search_enable`` = 0, a failed check 1 or
  after a refusal,
* no value-store write falls between a restart mark and the first
  ``record_start`` beat after it, and the F_0 that the unit holds for the run
  is ``first_spectrum`` of the first ``record_end`` beat after that
  ``record_start``,
* each granted read has ``rdata_valid`` three cycles later, and
  ``rdata_valid`` comes at no other time,
* no granted read addresses a word with a write of the search still queued,
  and no lane issues two read-modify-writes of one word in one time sample,
* in the walk of each time sample, the cycles that carry none of a channel
  step, a grant to the search and a datapath access of the accumulator number
  at most 32G + 64,
* the walk of each time sample of an admitted run ends before the close mark
  of the following record,
* pushes come one per cycle at most, and a push at a run end comes only in
  cycle E + 2,
* t_in rises by one per time sample up to 65,535 and then holds,
* SEARCH_STATUS changes only in the cycle after a verdict, a restart mark or
  a run_end mark, and no verdict or ``dedisp_ctrl_refused_event`` comes
  between a run_end mark and the next restart mark,
* the search reads the curve RAM on alternate cycles at most, and
  ``kfs_table_answer_checker`` holds the curve window to r + 8,
* no two pops come in consecutive cycles, which the queue proof assumes,
* the queue level equals the accepted pushes less the pops since reset and
  stays at or below 64,
* a shadow queue in the checker matches each popped head, so nothing is lost,
  duplicated or reordered,
* a drop comes only with a full queue and no pop, and a pop of an empty queue
  changes nothing.

Cover points of the top-level cases:

* each of the seven refusal reasons, a RATE refusal of a search that fits,
  and an admission,
* an admitted run with a decreasing curve, one with m_d > 0 for all trials,
  and a ring wrap inside a walk,
* a read-modify-write with open and add fields in one word,
* a walk stalled by a filterbank access,
* a merge that replaces H, one that adds a worse sample, a push at q = H_c,
  pushes with H_c = 0, a step-4 push in E + 1 and a push in E + 2,
* a push into a full queue with and without a pop, a pop of an empty queue,
  and pops on consecutive APB accesses,
* a curve read during a walk and a curve write refused while running,
* a run end during a walk (S = 3, see Tests).

Cover points reached only in ``dedisp_run_unit`` (see Tests) are named in its own
cover module, ``tb_dedisp_run_cover``, and ``make coverage`` counts them with
the others:

* a run end in the admission before the verdict
  (``search_run_end_before_verdict``) and after it with word A writes still
  to come (``search_run_end_after_verdict``),
* a run end with a port read in flight (``search_run_end_read_in_flight``),
  and a run_end and a restart mark in one cycle while a read is in flight
  (``search_commit_read_in_flight``),
* a broken frame during a walk (``search_broken_frame_in_walk``),
* a value beat from a restart mark to 11 cycles after it, which belongs to the
  old run (``search_old_beats_after_restart``),
* t_in held at 65,535 (``search_time_sample_held``),
* a walk that ends within 64 cycles of its deadline
  (``search_walk_near_deadline``, also named in the top-level cover module),
  and one that ends in the last cycle allowed (``search_walk_at_deadline``).

A cover point counts a cycle, so "each offset" is the test's own schedule,
which ends one run at every cycle of the admission and of a walk.

Tests
-----

The top-level cases run at LOG2_POINTS 12 and 13 against the reference model,
which computes queue entries, their order, the drop count, refusals and status
from this note. A NumPy brute-force dedispersion of the model's filterbank
values is the independent check of the series.

=========================  =====================================================================
Case                       What it checks
=========================  =====================================================================
``search_pulse``           a dispersed pulse from the ADC model is found at its trial, width and
                           spectrum, entries against the model and series against the NumPy
                           brute force
``search_pulse_offset``    a decreasing curve with its smallest u above 0 and k_0.u_min >= 2^15,
                           so m_d > 0 for all trials, against the model and the brute force
``search_noise``           Gaussian noise, the candidate count and each entry
``search_queue_full``      H_c = 0 and a low threshold fill the queue: drops counted, nothing
                           overwritten, pops on consecutive accesses, a pop and a push in one
                           cycle with the queue full and empty
``search_commit``          commits that change no search field, at S = 1 after a merge that
                           pushes in E + 1 and after one that leaves H for E + 2, and at S = 3
                           during a walk: the run-end push, the warm-up begins again, and the
                           new run's spectrum numbers start from its own F_0
``search_commit_stale``    a pulse in the old run just before a commit leaves no trace in the
                           new run
``search_stop``            a STOP at S = 3 during a walk and a new START: the run-end push,
                           SEARCH_STATUS after the run end, CHAIN_BUSY and the drain bound
                           unchanged
``search_reset``           reset during a walk with samples arriving, the queue empty after it,
                           and an access in the first cycle after the reset
``search_channel_change``  a commit from the search at C = 16 to C = 1 and back, with each
                           filterbank record compared with the model
``search_rate_change``     a commit from the heaviest admitted load to a faster S
``search_gain_curve``      gains loaded after the curve and the curve after the gains, both
                           read back and both used
``search_refusals``        each refusal reason, including a commit that changes C under a
                           curve loaded for another V, a switching diode and a search that fits
                           but fails RATE (Sizes): status, reason, interrupt, nothing searched,
                           filterbank records unchanged
``search_curve_access``    curve and SEARCH_CURVE_COUNT writes while running give PSLVERR,
                           curve reads during walks, and curve writes in the first cycles after
                           CHAIN_BUSY falls after a STOP, with the pushed candidates checked
``search_heaviest``        the heaviest loads of the size at S = 1 and S = 2 from the Sizes
                           table, with the walk-rule and deadline assertions on
``search_reference``       make targets only: the reference configuration at full size for 850
                           records, so the last 30 walks carry the full load, with a dispersed
                           pulse found at its trial, width and spectrum, entries against the
                           model and series against the NumPy brute force
=========================  =====================================================================

A run end falls inside a walk only at S of 2 or more, with a walk longer than
N/8 - 13 cycles. The walk of record t begins in c_t + 14, and the earliest run
end after it that does not close a record is c_t + N/8 + 1, after the first
spectrum of the next record. At S = 1 every STOP or commit ends the run after
a record close, when the walk has already ended. At S = 2 no admitted search
at LOG2_POINTS 12 or 13 is sure to walk that long, because neither its G.V
channel steps nor its fewest port cycles reach N/8 - 12. ``search_commit``
and ``search_stop`` therefore also run at LOG2_POINTS 12 with S = 3,
N_DM = 64, W = 1 and dk = 0 (204 of 240 words, 16(X + 2) = 22,016 of 22,830)
and end the run after the first spectrum of a record. Every walk there takes
at least G.V = 512 channel steps, more than N/8 - 13 = 499.

The top level cannot reach the other run-end cases. With C >= 16 the bounds
of Admission put the verdict by E_r + 416 and the word A writes by E_r + 352
at LOG2_POINTS 12, and by E_r + 544 and E_r + 640 at 13, all before
E_r + N/8, the earliest run end. A read in flight at a run end depends on the
design's timing, and the chain never breaks a frame. These cases are left to
``dedisp_run_unit``.

The unit tests have testbenches of their own, and a RAM model behind the
overlay port withholds up to 2 grants in every 32 cycles at random, as the
filterbank may.

======================  ==========================================================================
Test                    What it checks
======================  ==========================================================================
``dedisp_walk_unit``    bins after each time sample against a brute force, increasing and
                        decreasing curves, ring wraps, coalesced words, skipped adds, m_d > 0 and
                        the smallest rings at W of 3 or less
``dedisp_boxcar_unit``  the boxcar and the selection at W = 8 with the largest D that fits at the
                        test size: running sums, zero history before t_0, the read of
                        t - 2^(W-1) after the opening write, scores, the warm-up edge and ties
``dedisp_queue_unit``   pop and push in one cycle with the queue full and empty, reads of an empty
                        queue, drops, pops on consecutive APB accesses, reset with entries
``dedisp_run_unit``     ``kfs_dedisp`` whole with its checker, the value beats and marks driven
                        directly: a broken frame and a reset at every cycle from E_r + 1 to past
                        the word A writes, for an admitted run and for each refusal, and at every
                        cycle of a walk, run ends at the first cycle with a port read in flight
                        (commits at a frame boundary, broken frames, resets), a broken frame in
                        the last spectrum of a record after its first beats, old value beats
                        after a restart mark (V = 16, and V = 8 with the old ``record_start``),
                        commits in the walking phase, a close mark in E with the step-4 push
                        in E + 1 and the push in E + 2, refused runs whose verdict falls on the
                        last beat of a value-store word, a run of 65,600 time samples, and walks
                        that end 40 cycles before their deadline and in its last cycle
======================  ==========================================================================

``dedisp_run_unit`` runs thirteen cases, each a schedule of up to 1,500 runs at
LOG2_POINTS 11 (one at 10 and two at 12). Every kind of run end is also played with a reset
in its place, and in the first cycle after each reset the testbench writes the
curve and pops the empty queue. The pushes, the queue entries, drops and
CANDIDATE_LEVEL come from the reference model, run on the schedule that the
testbench played. SEARCH_STATUS must follow the Status rules with the verdict
in the run's first status change, by its bound and not after E, and a refused
run raises one refusal event, in the verdict cycle or the next. The testbench
checks every request against Overlay port use and Run end, every value-store
word against the beats of its record, every word A write against the model's
layout with its count and pointer for t_in, and every curve answer against its
bound. Two cases go beyond the filterbank's 2 grants in 32 cycles. To place a
walk end, they hold the last trial's state writes with the datapath marked
busy, and the hold is set from the walk end seen in the walk before.

We checked that ``dedisp_run_unit`` fails on two deliberate test bugs, each
applied to a copy of the tree and never to the product. In the first, the
port keeps delivering the reads in flight when a restart mark meets them:
``read_in_flight`` fails on ``a_walk_idle_cycles``. In the second, the walk
frame leaves its walking phase one cycle late at a run end. After a broken
frame or a STOP the closed port hides the extra cycle, and only a commit in
the walking phase shows it, so ``walk_commit_12`` commits at the frame
boundary inside walks that span more than a spectrum (LOG2_POINTS 12, S = 3,
V = 128, four groups with every delay 0). It fails on that bug with
``a_store_writes_before_verdict``, and the other eleven cases pass on it.
``search_commit`` at the top level fails on it as well, with
``a_no_request_before_old_writes_end`` in E + 2.

With the two fixes of the refusal and the verdict (Design review note, Run
end in the RTL) undone on a copy, ``admission_end`` fails on
``a_verdict_in_run``.

The refusal's value-store fix is reached by ``refusal_store`` alone. The
unit reaches its verdict max(V + 11, N_DM + 19) cycles after E_r, and the
value beats keep their phase to the restart mark, so the verdict moves only
in steps of 16 cycles and cannot be swept cycle by cycle across a word's
beats. Of the sizes 10 to 13, only LOG2_POINTS 12 with C = 16, S = 1 and
N_DM up to 112 puts the last beat of a value-store word (channel 24 of word
0, in E_r + 139) in the verdict cycle. The case plays each refusal after the
filterbank check there (RATE at N_DM up to 64 only), 78 runs in all, half of
them ended by a broken frame one to four cycles after that beat. Nine more
runs with N_DM from 128 to 256 move the verdict over the later beats of the
record, after the beat of channel 24 and on no word's last beat. The case
fails if any of the 78 runs is not refused with a word's last beat in its
verdict cycle, or if any of the nine has its verdict outside those later
beats of record 0. With the fix undone on a copy of the RTL it fails on
``a_no_request_unsearched`` in the cycle after the first such verdict, and
with that assertion removed as well, the testbench reports a request after a
refusal.

