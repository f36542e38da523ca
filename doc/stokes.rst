Stokes (kfs_stokes)
===================

The Stokes unit turns the separated X and Y spectra into the four 16-bit
Stokes products XX, YY, Re XY and Im XY, four channels per cycle. It is a
fixed pipeline with no memory. The products are scaled by a host-set shift,
rounded and saturated, and the saturations of each spectrum are counted into
its status.

Ports
-----

================================  =========  ==============================================
Port                              Direction  Meaning
================================  =========  ==============================================
``cfg``                           in         committed configuration, ``stokes_shift`` used
``separate_stokes_frame``         in         frame beat from the separation unit
``separate_stokes_x``             in         X of four channels
``separate_stokes_y``             in         Y of the same four channels
``stokes_sk_frame``               out        frame beat to the SK unit
``stokes_sk_data``                out        four channels of ``kfs_stokes_t``
``stokes_ctrl_saturation_event``  out        one-cycle pulse per spectrum with a saturation
================================  =========  ==============================================

Arithmetic
----------

For each channel, with X = xr + j.xi and Y = yr + j.yi as 18-bit integers, the
unit forms the exact products

=========  ======================  ===============
Output     Full-precision value v  Output range
=========  ======================  ===============
``xx``     xr^2 + xi^2             0 to 65,535
``yy``     yr^2 + yi^2             0 to 65,535
``xy_re``  xr.yr + xi.yi           -32,768 to 32,767
``xy_im``  xi.yr - xr.yi           -32,768 to 32,767
=========  ======================  ===============

so XY is X times the conjugate of Y. With s = ``stokes_shift`` (0 to 31), each
value is rounded half up and then clipped to its output range:

.. math::

   q = \left\lfloor (v + 2^{s-1}) / 2^s \right\rfloor \quad (s > 0), \qquad q = v \quad (s = 0)

The floor is taken toward minus infinity, so for negative XY values an exact
half rounds toward plus infinity as well (v = -3, s = 1 gives -1).

Saturation count
----------------

A channel is saturated in a spectrum when the clip changed at least one of its
four values. On the frame_end beat of each spectrum the unit adds the number
of saturated channels of that spectrum (0 to N/2) to the incoming
``status.saturation_count`` and caps the sum at 65,535. The other status
fields and the tag pass unchanged. ``stokes_ctrl_saturation_event`` is
asserted for one cycle together with the output frame_end beat of every
spectrum that had at least one saturated channel in this unit.

Configuration
-------------

The unit keeps its own copy of ``stokes_shift``. It loads the copy from
``cfg`` on a frame_start beat whose ``tag.config_count`` differs from the
count it last loaded, and on the first frame_start after reset. The new shift
applies from that frame_start beat on. A reset clears the output valid and
the beats in flight.

Timing
------

Every output beat leaves exactly 7 cycles after its input beat, with its
valid, frame_start, frame_end and tag. Each 18 x 18 multiply is split on one
factor into a 9-bit signed and a 9-bit unsigned part over two register
stages, so no adder in the unit is wider than 29 bits.

Structure
---------

``kfs_stokes`` holds no logic of its own. It wires one
``kfs_stokes_channel`` for each of the four channels of a beat and one
``kfs_stokes_frame``, so that each can be laid out as a piece of its own.

- ``kfs_stokes_channel`` registers X and Y of its channel and forms the four
  products from stage 1 to the output register of stage 7. It returns its
  saturation flag from stage 5.
- ``kfs_stokes_frame`` delays the frame beat, keeps the shift copy and counts
  the saturated channels into the status. It hands the shift to the channels
  from its stage 1 register, and every channel carries its own copy of the
  shift through the later stages.

Every signal between the two leaves a register. The shift reaches a register
directly in each channel, and the saturation flags reach the stage 6 count
through a population count of four bits.
