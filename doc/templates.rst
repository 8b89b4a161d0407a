Matched-filter templates
========================

The filter bank is loaded at run time with one template per pulse shape, and the testbench builds those templates
with the Python package in ``dv/model`` (``mfb_model.templates.make_templates``). This page gives the definitions
it uses, so that anyone can rebuild the same bank with other tools.

Pulse shapes
------------

Every template is matched to a pulse measured in samples of its own level. The pulse is a Gaussian with a full width
at half maximum of 1 level sample (width 0) or 1.41 level samples (width 1). A scattered pulse is that Gaussian
convolved with a one-sided exponential ``exp(-t / tau) / tau`` for ``t >= 0``, which is the exponentially modified
Gaussian. The arrival time of a pulse is the centre of its Gaussian.

A level sample sums the signal over its bin, so we integrate the pulse over unit bins centred on whole level samples
(a difference of its cumulative distribution) rather than sampling it at points.

Template index ``k = 2 * tau_state + width``:

===== ====== ============================== ===================
k     width  tau (level samples), large     tau, small
===== ====== ============================== ===================
0, 1  0, 1   0                              0
2, 3  0, 1   1                              2
4, 5  0, 1   2                              \-
6, 7  0, 1   4                              \-
===== ====== ============================== ===================

Taps
----

The filter computes ``y[t] = sum over j of c[j] x[t - j]``, so the matched filter is the pulse reversed in time.
Tap ``j`` holds the binned pulse at time ``centre - j``. Unscattered templates are centred on tap ``taps/2 - 1``
and have a zero last tap, so they are symmetric about the centre and survive the filter's folding unchanged.
Scattered templates are centred on tap ``taps - 3``, which leaves two taps for the leading half of the Gaussian and
the rest for the reversed tail. At tau 4 in the large build the tail is cut at about ``exp(-7)`` of its peak.

Each template is scaled to unit energy, multiplied by 2048 and rounded to the nearest integer, which gives the
12-bit Q11 coefficients. After rounding the generator checks that the energy is still within 1% of one. In practice
the error is below 0.1%, so the filter outputs are S/N directly.

Group delay
-----------

The group delay ``gd`` is the lag at which a template's float response to an unscattered Gaussian pulse of the same
width, arriving at time 0, peaks. We evaluate the response at whole lags, take the largest one and refine it with the
three-point parabola, then round to sixteenths of a level sample.

We probe every template with the unscattered pulse because the arrival time is defined as the Gaussian centre, and
because unscattered pulses often win on a scattered template. A narrow pulse that arrives half a sample off the grid
is split over two bins and looks like a short exponential tail, so a scattered template beats the unscattered ones for
about a third of all unscattered pulses in the large build. Probing with the template's own scattered pulse would put
every scattered delay on its centre tap, and an unscattered pulse that wins there would be stamped up to 0.7 level
samples early. The price is that a truly scattered pulse is stamped late, by up to 1.4 level samples at tau 4, and no
target constrains that.

====== ============================ ================================================
build  unscattered (k = 0, 1)       scattered (k = 2 and up)
====== ============================ ================================================
small  112 (7 level samples)        192, 191
large  240 (15)                     453, 452, 448, 447, 444, 442
====== ============================ ================================================

With these delays the time-of-arrival identity of the interface specification returns the Gaussian centre of an
unscattered pulse. For example, a width-0 pulse at level 2 that arrives at raw sample 1,000.0 peaks in the output
15 level samples later in the large build, and the stamp subtracts ``240 << 2`` sixteenths (less the half-bin term)
to move it back.

Tau grid across levels
----------------------

A raw-sample tau appears on several levels: tau 4 at level L is tau 2 at level L + 1 and tau 1 at level L + 2. The
pulse widths do not repeat the same way, because every level has the same two widths in its own samples. A scattered
pulse is therefore matched exactly only at the level it was made at, but a finer level often gives a slightly higher
S/N with a wider mismatched template, because its finer bins lose less of the pulse. There the injected tau can lie
beyond the largest tau of the bank. The tau estimate of the interface specification deals with this by choosing a
template by its vertex value on each level and by preferring, within a cluster, a member whose tau state is bounded on
both sides by the grid. A bank made from templates averaged over the sub-sample arrival phase was tried in the model
and did not raise the share of right tau choices, so the templates stay on the sample grid.

Test input
----------

``mfb_model.templates.pulse`` injects a pulse at an arrival time in raw samples (fractions allowed), with the width
and tau scaled to the chosen level, and scales it so that the ideal matched-filter S/N at that level equals the
requested value in white noise of a given sigma per raw sample. ``noise`` draws that white noise from a seeded NumPy
generator, and ``to_samples`` rounds to 16-bit raw samples. ``mfb_model.reference`` holds the float filter
(``np.convolve`` on the float templates) that the S/N, time and tau targets are measured against.
