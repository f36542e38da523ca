Sample ingress (kfs_ingress)
============================

The ingress captures the two ADC lanes, cuts the sample stream into frames of
N samples per polarization and sends them to the PFB with their tag and
status. It also holds the test source that can replace the ADC, the
alignment-pattern check, the overrange counter, the sample histogram and the
noise-diode sequencer. Samples are 8-bit two's complement, and sample 8m+l of
a lane arrives in byte l (bits [8l+7:8l]) of pin beat m.

Ports
-----

====================================  =========  =================================================
Port                                  Direction  Meaning
====================================  =========  =================================================
``adc_x_data``, ``adc_x_valid``       in         X lane, eight samples per beat
``adc_y_data``, ``adc_y_valid``       in         Y lane
``cfg``                               in         committed configuration (source and diode fields)
``live``                              in         settings that act at once
``ctrl_ingress_start``                in         start pulse
``ctrl_ingress_stop``                 in         stop pulse
``ctrl_ingress_commit_armed``         in         a commit is armed
``ctrl_ingress_commit_spectrum``      in         armed spectrum A
``ctrl_ingress_pps_count``            in         PPS count of the current pin beat
``ctrl_ingress_sample_offset``        in         sample offset of the current pin beat
``ingress_ctrl_running``              out        a run is in the ingress
``ingress_ctrl_spectrum``             out        first spectrum still open for a commit
``ingress_ctrl_commit_taken``         out        spectrum A begins in this cycle
``ingress_ctrl_config_count``         out        config count of the newest spectrum begun
``ingress_ctrl_spectrum_event``       out        one pulse per spectrum sent
``ingress_ctrl_zero_filled_event``    out        one pulse per zero-filled beat sent
``ingress_ctrl_overrange_event``      out        overrange samples in one beat (0 to 16)
``ingress_ctrl_pattern_error_event``  out        one pulse per pin beat failing the pattern check
``table_req``, ``table_rsp``          in, out    histogram readout (``TABLE_HISTOGRAM``)
``noise_diode``                       out        noise-diode drive
``ingress_pfb_frame``                 out        frame beat
``ingress_pfb_x``, ``ingress_pfb_y``  out        eight samples per polarization
====================================  =========  =================================================

Timing reference
----------------

The pins, ``ctrl_ingress_start``, ``ctrl_ingress_stop``,
``ctrl_ingress_pps_count`` and ``ctrl_ingress_sample_offset`` are registered
once. We call the beat on the pins in cycle t "pin beat t". Pin beat t is
decided on (frame numbering, commit, diode) in cycle t+1, and its samples
leave on ``ingress_pfb_x`` and ``ingress_pfb_y`` in cycle t+8. The latency
is fixed, and every frame beat and its status move with their samples.

Runs and frames
---------------

A start pulse in cycle t, while the ingress is stopped, makes pin beat t
sample 0 of spectrum 0. Every following pin beat is the next beat of the run,
whatever its valid bits. Spectrum s, frame cycle c (0 <= c < N/8) is pin
beat t + s*N/8 + c, and it carries samples 8c to 8c+7 of that spectrum. A
start pulse that arrives while a run is in progress is ignored.

A stop pulse in cycle u ends the run after the spectrum that contains pin beat
u. The ingress sends that spectrum whole and drops valid after its frame_end.
A stop in the same cycle as the start gives a run of one spectrum, and a stop
while stopped does nothing. A start pulse is accepted again for the first pin
beat after the last spectrum of a run.

Frames leave on ``ingress_pfb_frame`` with valid high on every beat of the run,
frame_start on cycle 0 and frame_end on cycle N/8-1.
``ingress_ctrl_running`` is high from cycle t+1 until the cycle of the last
frame_end on ``ingress_pfb_frame``, both included.

Zero fill
---------

A pin beat of the run in which ``adc_x_valid`` or ``adc_y_valid`` is low is
sent as zeros on both polarizations. Each such beat raises
``ingress_ctrl_zero_filled_event`` once, in the cycle it leaves, and sets
``zero_filled`` in the status of its own spectrum. While the test source is
enabled the valid bits are ignored and nothing is zero-filled.

Tag and status
--------------

==================  ===========================================================
Tag field           Value for spectrum s
==================  ===========================================================
``spectrum``        s, counted from 0 at the start of the run (48 bits)
``pps_count``       ``ctrl_ingress_pps_count`` registered with pin beat t + s*N/8
``sample_offset``   ``ctrl_ingress_sample_offset`` registered with the same beat
``config_count``    parameter set of the spectrum (see Configuration)
``diode_on``        diode state of the spectrum
==================  ===========================================================

=====================  ==========================================================
Status field           Value on the frame_end beat of spectrum s
=====================  ==========================================================
``zero_filled``        any beat of spectrum s was zero-filled
``diode_transition``   spectrum s is a diode transition spectrum
``fft_overflow``       0
``saturation_count``   0
=====================  ==========================================================

``zero_filled`` here covers the spectrum's own beats only. The PFB extends it
to the three following spectra, whose windows also hold the beat.

Configuration and commit
------------------------

The ingress is where the config count starts. It keeps a 16-bit count that
wraps. Spectrum 0 of every run gets the count plus one. The ingress decides on
a commit in the cycle it decides spectrum s (cycle t + 1 + s*N/8). If
``ctrl_ingress_commit_armed`` is high and ``ctrl_ingress_commit_spectrum``
equals s in that cycle, spectrum s gets the count plus one and
``ingress_ctrl_commit_taken`` is asserted in that same cycle. An armed commit
for spectrum 0 at a start is taken, and the count still rises by one only.
``ingress_ctrl_config_count`` shows the count of the newest spectrum decided,
from the cycle after the decision.

``ingress_ctrl_spectrum`` in cycle v is the first spectrum whose decision is
made in cycle v+1 or later. While stopped it is 0. In the cycle of the
decision of spectrum s it is s+1, and in the other cycles of a run it is the
number of the next spectrum to be decided. From the second cycle after the last
pin beat of a run it is 0 again, while ``ingress_ctrl_running`` stays high
until the last frame has left. A commit armed for a spectrum below this value can
never be taken in the current run.

The ingress uses the ``source_*`` and ``diode_*`` fields of ``cfg``. It loads
them in the decision cycle of every spectrum whose config count differs from
the previous spectrum, which is spectrum 0 of every run and a taken commit.

Test source
-----------

With ``source_enable`` set, the test source replaces the ADC samples of every
beat of the run, before the zero fill, the overrange counter and the histogram.
The alignment-pattern check always sees the pins. The source advances on every
beat of the run, whether it is enabled or not, and restarts at spectrum 0.

For beat m of the run (m = 0 is sample 0 of spectrum 0) and lane l, with
step, A_t and A_n the ``source_tone_step``, ``source_tone_amplitude`` and
``source_noise_amplitude`` in force for the spectrum of beat m:

- phase. base(0) = 0, base(m+1) = (base(m) + 8*step) mod 2^32, and
  phase(m, l) = (base(m) + l*step) mod 2^32.
- tone. With i = phase[31:22], j = i[7:0] when i[8] = 0 and 255 - i[7:0]
  otherwise, tone = (A_t * Q[j] + 1024) >> 11, negated when i[9] = 1. The
  table is Q[j] = round(2047 * sin(2 pi (j + 0.5) / 1024)) for j = 0 to 255.
  The tone is a symmetric rounding of A_t * sin(2 pi (i + 0.5) / 1024).
- noise. Each lane of each polarization has its own 31-bit LFSR, index
  k = 8*pol + l with pol 0 for X. It starts from seed(k) = 19088743 * (k+1)
  (hex 1234567 times k+1) at beat 0 of the run. One step is
  s = ((s << 1) | (s[30] XOR s[27])) mod 2^31, and every beat steps 8 times.
  u is the low byte of the state after the beat's 8 steps, read as signed.
  noise = floor((A_n * u + 64) / 128).
- sample = clip(tone + noise, -128, 127).

X and Y carry the same tone with their own noise. Noise of 20 LSB rms needs
A_n of about 35, because u has an rms of 73.9.

Overrange
---------

Every beat that leaves, except zero-filled beats, is checked. A sample is
overrange when its magnitude (128 for -128) is at or above
``live.overrange_level``. For pin beat u, which leaves in cycle u+8,
``ingress_ctrl_overrange_event`` carries the number of overrange samples of
the beat over both polarizations (0 to 16) in cycle u+9. The level is the one
in force in cycle u+8.

Alignment-pattern check
-----------------------

The ADC capture block sends a ramp in which sample n of a lane has the byte
value n mod 256. Byte l of one beat is byte 0 plus l, and byte 0 rises by 8
from one beat to the next (mod 256). The check runs on the registered pins
while ``live.align_check_enable`` is set, whether the ingress is running or
not, and each polarization is checked on its own beats with valid high.

- The first valid beat of a polarization after the check is enabled only sets
  the reference (lane byte 0) and locks the check.
- Each later valid beat is compared with the reference. Byte l must equal
  reference + 8 + l. The beat's byte 0 becomes the new reference whether it
  matched or not, and the check locks again at once after a slip.
- Clearing ``align_check_enable`` unlocks both polarizations.

``ingress_ctrl_pattern_error_event`` is asserted for one cycle, cycle u+2 for
pin beat u, when either polarization fails. The enable is the one in force in
cycle u+1. Control counts these events, and the count is of beats, not of
samples. A single bad byte 0 costs two errors, one on its own beat and one on
the next.

Histogram
---------

The histogram counts 256 bins per polarization in two single-port RAMs of
256 x 32 bits. A ``live.histogram_start`` pulse in cycle v clears every bin
and starts a program of H = ``live.histogram_cycles`` beats. The program's
beats are the beats of ``ingress_pfb_frame`` with valid high in cycle v+1 or
later, numbered b = 0 to H-1. Beat b is sampled when b is even and the beat
is not zero-filled. The sample is taken from lane (b/2) mod 8 of each
polarization. After beat H-1 the histogram freezes until the next start. A
sample s falls into bin s + 128, and counts saturate at 2^32 - 1. A start
pulse during a program begins a new one.

Reads use the even cycles of a free-running slot counter and writes the odd
ones. A bin is written five cycles after it is read: three cycles of RAM read
latency, one for the registered count and one for the increment. The two
samples read two and four cycles before a sample are not yet written when it
is read, so a sample on the same bin as either of them takes the newer of
their counts from a short history of written counts instead of the RAM. The bins are cleared through a flag per bin (512 flops).
The clear takes no cycles, and a bin with its flag clear reads as 0. The
flags are cleared by reset as well.

The table ``TABLE_HISTOGRAM`` is read-only. Index pol*256 + bin (pol 0 for X)
returns the 32-bit count.

=============================================  ============  ======
Request                                        Answer        Effect
=============================================  ============  ======
read, index < 512, no program running          done, rdata   none
read while a program is running or draining    error         none
read, index >= 512                             error         none
any write                                      error         none
=============================================  ============  ======

A program drains for seven cycles after its last beat, while its last samples
are still being counted. A read seen in cycle a+7 or earlier, where a is the
cycle of the last program beat, is refused. A request is seen in the first
cycle its valid is high, and ``done`` is a one-cycle pulse four cycles later,
also for a refusal. The formal table job (Formal proofs note, Table port
harnesses) proves this bound in every state of the unit, with a program
counting or draining. After a ``done`` the unit ignores the request until its
valid falls.

Noise diode
-----------

With ``diode_enable`` set and ``diode_period`` P not zero, spectrum s of the
run is a diode-on spectrum when (s - s0) mod P < ``diode_on``, where s0 is the
spectrum at which the diode fields were last loaded (0, or the spectrum of a
taken commit). Otherwise the diode is off. The state is the tag's
``diode_on``.

The ``noise_diode`` pin follows the state of the spectrum of pin beat v-2 in
cycle v, and it is low when no run holds pin beat v-2. With the start pulse
in cycle t, spectrum s begins with pin beat t + s*N/8, so the pin shows the
state of spectrum s in cycles t + s*N/8 + 2 to t + (s+1)*N/8 + 1. A switch
at spectrum k moves the pin in cycle t + k*N/8 + 2, two cycles after the pin
beat that carries sample 0 of spectrum k. A run that ends after S spectra
leaves the pin low from cycle t + S*N/8 + 2.

The state before spectrum 0 of a run counts as off. A switch happens at
spectrum k when the state of k differs from the state of k-1. Spectra k to
k + 2 + ``diode_settle`` are transition spectra. The first three are the
spectra whose PFB window spans the switch, and the rest give the receiver
time to settle. A new switch inside a transition run starts the count again
from its own spectrum. Transition spectra never carry over from one run into
the next, because each run counts the state before its spectrum 0 as off.

Reset
-----

Reset stops the ingress, ends any run without a frame_end, clears the
histogram flags and the pattern-check lock, holds ``noise_diode`` low and
ignores the pins until it is released. The config count resets to 0.

Verification
------------

The unit testbench (``dv/unit/ingress/run.sh``) plays a per-cycle scenario
from a Python model written from this note and compares every output of the
unit in every cycle, including the table answers. It runs from random initial
state with the port assertions of ``kfs_ingress_checker`` bound in.

==========================================  ================================================
Check                                       Stimulus
==========================================  ================================================
framing, numbering and tags                 runs of 10, 5 and 1 spectra with PPS time
zero fill and status                        valid drops at cycle 2 and at the last cycle of
                                            a frame, and a three-beat drop on both lanes
stop at a frame boundary                    stop in mid-frame, on a frame's last beat, in the
                                            start cycle, and while stopped
commit and race rule                        commits at spectra 5, 2 and 0 (with the start), and
                                            an arm for a spectrum already passed
test source                                 tone and noise at two settings switched by a
                                            commit, with the lane valids low
overrange                                   three levels, including 0
alignment pattern                           ramp with a bad lane, a bad byte 0, a slip, invalid
                                            beats and a disable in between
histogram                                   runs of equal samples, zero-filled beats, all 512
                                            bins read back, refusals
noise diode                                 three period settings, settle 0 to 2, a run
                                            stopped inside a transition
reset in mid-run                            reset while a program counts, a read and a start
                                            in the first cycles after it
==========================================  ================================================

The script runs LOG2_POINTS 10 and 12 by default, and both pass. The full
size also passes (``dv/unit/ingress/run.sh 17``).
