Senecio-EC interface specification
==================================

Senecio-EC is the receive and transmit DSP of one four-pair copper port. It
takes four 10-bit ADC streams and the transmit symbols from the PCS, cancels
echo, NEXT and FEXT, equalizes each pair with a 32-tap FFE and either a 24-tap
DFE (DFE build) or a modulo slicer behind the partner's Tomlinson-Harashima
precoder (THP build), and hands PAM16 decisions and soft values back to the
PCS. This document fixes everything seen at the ports and registers, and the
boundaries between the units inside, so that the RTL, the reference model and
the tests can be written from it independently.

Where this document gives a figure, the RTL and the reference model use
exactly that figure. Names in ``SEC_*`` form are the macros of
``rtl/sec_defs.vh``. Where a formula names a tap count (``SEC_ECHO_TAPS``
and the like), it means the tap count of the build, which the top parameters
set and which is the full size by default.

Clock, reset and cadence
------------------------

The block has one clock, ``clk``, at 400 MHz, and one reset sink with
``reset`` and ``reset_req``. There is no other clock domain.

``reset`` is active high and synchronous (Avalon ``synchronousEdges`` BOTH).
It clears every control register, the transmit history, the decision
histories and the precoder history. Coefficient storage (both banks, live
guard bits included) is data and keeps its contents across ``reset``. While
``reset`` is high no sink takes a beat. In the first cycle after ``reset``
falls the sample and symbol sinks take a beat like any other, and the
management slave takes a command under the allowance.

Every valid, ``irq`` and ``s_mm_waitrequest`` is driven straight from a
register, and ``reset`` reaches no output through logic. The ports therefore
go idle one cycle after ``reset`` is first sampled high. In the table, r is
the first cycle with ``reset`` high and f the first cycle with ``reset`` low
again (f = r + 1 for a one-cycle reset). In cycle r the ports still show what
was registered before it, so a decision or line-driver beat due in r leaves
as usual. A response or diagnostics beat presented in r is dropped with the
rest of the interface state, because both ends are reset at the same edge.

.. list-table:: Output state around ``reset``
   :header-rows: 1

   * - Port
     - Idle value
     - Idle in cycles
     - First cycle it may be active
   * - ``m_decision_valid``
     - 0
     - r + 1 to f
     - f + 12, for a sample beat in f
   * - ``m_txdac_valid``
     - 0
     - r + 1 to f
     - f + 3, for a symbol beat in f
   * - ``m_diag_valid``
     - 0
     - r + 1 to f
     - after a ``CAPTURE`` taken in f or later takes effect
   * - ``s_mm_waitrequest``
     - 1
     - r + 1 to f
     - f + 1 (low)
   * - ``s_mm_readdatavalid``
     - 0
     - r + 1 to f
     - the answer to a read taken in f or later
   * - ``s_mm_writeresponsevalid``
     - 0
     - r + 1 to f
     - the answer to a write taken in f or later
   * - ``irq``
     - 0
     - r + 1 to f
     - f + 4, for an ``IRQ_ENABLE`` write taken in f

A master that sends a command in cycle f sees ``waitrequest`` high and has
the command taken under the allowance, as it would after any rise of
``waitrequest``. ``irq`` cannot rise before f + 4 because ``IRQ_ENABLE``
resets to 0 and a write takes effect three cycles after it is taken.

The line rate is the ``CTRL.RATE`` field. At 400 MBd a symbol arrives on every
cycle, at 200 MBd on every other cycle. The sample port's valid marks the
symbol cycles, and ``s_txsym_valid`` must be high on exactly the same cycles.
Pipeline registers advance on every cycle and carry a valid bit, while state
indexed by symbol (tap chains, histories, decision feedback) advances only on
symbol cycles. The same RTL serves both rates with the same cycle latency.
A ``CTRL.RATE`` write applies to every beat from then on, those already in
the pipeline included, because the rate is not carried with the beats. A
real line restarts when its rate changes, so we leave the decisions around
the write undefined rather than finish the old beats at the old rate.

A beat off the cadence sets ``IRQ_STATUS.CADENCE_ERR``. At 200 MBd that is a
valid in two consecutive cycles on either sink. At both rates it is a cycle in
which ``s_sample_valid`` and ``s_txsym_valid`` differ. The beat is processed
anyway, and the alignment of replicas, decision feedback and adaptation
regressors is then undefined until the cadence is regular again for
``SEC_ECHO_TAPS`` + 192 symbols (``SEC_FLUSH``), so every adaptation update
decided in that time is undefined. The time ends in cycle
``T0(i + SEC_FLUSH)``, i being the first beat after the fault, so an update
decided in that cycle or later is defined again. At 400 MBd a gap in valid is no error, and it leaves the
same alignment undefined from its first cycle: an update decided in a gap
or after it within that time is undefined even when its residual came
before the gap, because the regressor is read a fixed number of symbols
behind the newest transmit symbol. The line-driver words follow the precoder
recursion over beats, gaps or not.

Ports
-----

All ports are synchronous to ``clk``. Avalon properties not listed take
their defaults from the Avalon Interface Specifications.

.. list-table:: Clock and reset
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock sink, 400 MHz
   * - ``reset``
     - in
     - 1
     - reset sink, active high, ``synchronousEdges`` BOTH
   * - ``reset_req``
     - in
     - 1
     - reset request, leads ``reset`` by at least ``SEC_RESET_REQ_LEAD``
       (1,024) cycles, see `Reset request`_

.. list-table:: Streaming ports (Avalon-ST, no ready)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_sample_valid``
     - in
     - 1
     - sample beat
   * - ``s_sample_data``
     - in
     - 40
     - pair p ADC sample at bits [10p+9:10p], two's complement
   * - ``s_txsym_valid``
     - in
     - 1
     - transmit symbol beat, on the same cycles as ``s_sample_valid``
   * - ``s_txsym_data``
     - in
     - 16
     - pair p level index at bits [4p+3:4p]
   * - ``m_txdac_valid``
     - out
     - 1
     - line-driver word beat, ``SEC_TXDAC_LAT`` (3) cycles after the
       ``s_txsym`` beat it carries
   * - ``m_txdac_data``
     - out
     - 40
     - pair p line-driver word at bits [10p+9:10p]
   * - ``m_decision_valid``
     - out
     - 1
     - decision beat
   * - ``m_decision_data``
     - out
     - 80
     - pair p at bits [20p+19:20p]: decision index at [20p+19:20p+16],
       soft value at [20p+15:20p]

The four streaming ports have ``readyLatency`` 0 and no ready signal, one
symbol per beat (``dataBitsPerSymbol`` equal to the data width), no
packets, no channel and no error signal. The layout of the pairs inside the
symbol is the one given above.

.. list-table:: Management port (Avalon-MM slave) and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_mm_address``
     - in
     - 14
     - word address
   * - ``s_mm_read``
     - in
     - 1
     - read command
   * - ``s_mm_write``
     - in
     - 1
     - write command or write burst beat
   * - ``s_mm_writedata``
     - in
     - 32
     - write data
   * - ``s_mm_byteenable``
     - in
     - 4
     - byte lanes of a write
   * - ``s_mm_burstcount``
     - in
     - 8
     - beats in the burst, 1 to 128
   * - ``s_mm_waitrequest``
     - out
     - 1
     - see `Management port`_
   * - ``s_mm_readdata``
     - out
     - 32
     - read data
   * - ``s_mm_readdatavalid``
     - out
     - 1
     - read beat valid
   * - ``s_mm_response``
     - out
     - 2
     - ``00`` OKAY, ``10`` SLAVEERROR, with each read beat and each write
       response
   * - ``s_mm_writeresponsevalid``
     - out
     - 1
     - write response valid
   * - ``irq``
     - out
     - 1
     - interrupt sender, level, associated with ``s_mm``

The slave's properties are ``addressUnits`` WORDS, ``dataWidth`` 32,
``maximumPendingReadTransactions`` 4, ``maximumPendingWriteTransactions`` 4,
``waitrequestAllowance`` 2, ``burstcountUnits`` WORDS,
``linewrapBursts`` false, ``burstOnBurstBoundariesOnly`` false and
``useWaitRequest`` true. ``irq`` has ``irqScheme`` NONE and is associated
with ``s_mm``.

.. list-table:: Diagnostics port (Avalon-ST source with ready)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_diag_data``
     - out
     - 128
     - four 32-bit symbols, symbol 0 at bits [127:96]
   * - ``m_diag_valid``
     - out
     - 1
     - beat valid
   * - ``m_diag_ready``
     - in
     - 1
     - sink ready
   * - ``m_diag_startofpacket``
     - out
     - 1
     - first beat of a packet
   * - ``m_diag_endofpacket``
     - out
     - 1
     - last beat of a packet
   * - ``m_diag_empty``
     - out
     - 2
     - empty symbols in the last beat

The diagnostics source has ``readyLatency`` 1, ``readyAllowance`` 2,
``dataBitsPerSymbol`` 32, ``symbolsPerBeat`` 4,
``firstSymbolInHighOrderBits`` true and ``maxChannel`` 0.

.. list-table:: Conduits
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``phase_code``
     - out
     - 7
     - sampling phase code for the interpolator, 128 codes per symbol
   * - ``train_state``
     - out
     - 3
     - start-up sequencer state, see `Start-up sequence`_
   * - ``retrain_req``
     - out
     - 1
     - retrain request to the PCS

Number formats
--------------

Every value is two's complement unless it is an index or a count. A format
written Qm.f has f fraction bits and m + f bits in all, sign included.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Format and value
   * - ADC sample x
     - 10
     - integer, -512 to 511
   * - level index
     - 4
     - 0 to 15, level a = 2 * index - 15
   * - level a
     - 5
     - odd integer, -15 to 15 (0 only while quiet)
   * - line-driver word
     - 10
     - Q5.5, value in level units
   * - precoded value v (THP build)
     - 10
     - Q5.5, -16 to 16 - 1/32
   * - trimmed sample
     - 14
     - Q12.2, in ADC LSB at unity gain
   * - echo and NEXT coefficient
     - 18
     - Q7.11, trimmed-sample units per level unit
   * - echo chain sum
     - 31
     - Q20.11, cannot overflow
   * - echo chain sum (THP build)
     - 36
     - Q20.16, cannot overflow
   * - NEXT chain sum
     - 29
     - Q18.11, cannot overflow
   * - NEXT chain sum (THP build)
     - 35
     - Q19.16, cannot overflow
   * - replica (echo plus three NEXT)
     - 33
     - Q22.11, cannot overflow
   * - replica (THP build)
     - 38
     - Q22.16, cannot overflow
   * - residual r (FFE input)
     - 16
     - Q13.3, saturated
   * - FFE coefficient
     - 18
     - Q3.15
   * - FFE sum
     - 39
     - Q21.18, cannot overflow
   * - FFE output y
     - 24
     - Q10.14 in level units, saturated
   * - DFE and FEXT coefficient
     - 18
     - Q4.14 per level unit
   * - THP precoder and training feedback coefficient
     - 18
     - Q4.14
   * - training feedback product ``9 * Q`` (THP build)
     - 23
     - Q9.14
   * - DFE tail (taps 5 to 24) and FEXT tail (lags 5 to 17)
     - 28
     - Q14.14, cannot overflow
   * - slicer value z
     - 29
     - Q15.14, cannot overflow
   * - FEXT tail (lags 5 to 17), slicer value z and folded value f (THP
       build)
     - 30
     - Q16.14, cannot overflow
   * - modulo count k (THP build)
     - 3
     - integer, -2 to 2
   * - unfolded decision u (THP build)
     - 8
     - integer, a + 32 * k, -79 to 79 (0 before the first decision)
   * - soft value
     - 16
     - Q8.8 in level units, saturated
   * - slicer error e
     - 16
     - Q8.8, saturated
   * - live coefficient with guard bits
     - 24
     - the 18-bit format extended by ``SEC_GUARD_W`` (6) fraction bits

Rounding is always round half up: add half an LSB of the result, then shift
right arithmetically. Saturation clips to the most positive or most negative
code of the result width and sets the unit's sticky overflow bit in
``IRQ_STATUS``, in the cycle `Interrupt`_ gives. Nothing else wraps, except
the THP modulo and the phase accumulator of the timing loop, which are
intended.

Datapath arithmetic
-------------------

Symbols are counted by beat. Beat i is the i-th cycle with
``s_sample_valid`` high after ``reset``. ``x_p(i)`` is pair p's ADC sample in
beat i, and ``a_q(m)`` is the level of pair q in ``s_txsym`` beat m, or 0
when beat m is quiet (``CTRL.QUIET`` set in cycle ``T0(m)``). ``T0(i)`` is the cycle of beat i.

Ingress
~~~~~~~

Each pair's sample is trimmed and delayed. With offset ``o_p`` and gain
``g_p`` (``TRIM_p``)::

    u = x - o_p                                (11 bits)
    t = sat14((u * g_p + 2^7) >>> 8)           (Q12.2)

The gain is unsigned Q2.10, so 1024 is unity. A sample clips when
``x >= L`` or ``x <= -L - 1``, with L the ``CLIP_CFG.LEVEL`` field (reset
511, which flags the two rail codes).

Bulk delay removes skew between pairs. With settings ``d_p``
(``DELAY_p.BULK``, 0 to 31), pair p is delayed by ``b_p = d_p - min(d_0..d_3)``
symbols, so the latest pair is never delayed. The aligned stream carries at
aligned index j the trimmed sample ``t_p(j) = trim(x_p(j - b_p))`` and the
clip flag judged on the same delayed sample ``x_p(j - b_p)``. For aligned
indices below ``b_p`` after ``reset`` the delayed sample is taken as 0. The decision for aligned index j is called decision j. Its
latency is measured from ``T0(j)``, the beat that carries the last of its
four samples.

Echo and NEXT replica
~~~~~~~~~~~~~~~~~~~~~

With the alignment depth ``A_p`` (``DELAY_p.ALIGN``, 0 to 63) of victim
pair p, echo coefficients ``E_p[k]`` and NEXT coefficients ``N_pq[k]``::

    D = j - SEC_ALIGN_OFFSET - A_p             (SEC_ALIGN_OFFSET = 8)
    R_p(j) = sum_{k=0}^{319} E_p[k] * a_p(D - k)
           + sum_{q != p} sum_{k=0}^{127} N_pq[k] * a_q(D - k)

Every product and sum is exact (Q22.11). In the THP build the symbol is the
precoded value v (Q5.5), so each product has 16 fraction bits and the
replica is Q22.16, still exact. ``A_p`` is the
analog round trip of pair p in symbols (from the ``s_txsym`` beat to the
``s_sample`` beat that carries the echo of tap 0), plus ``b_p``, less
``SEC_ALIGN_OFFSET``. The smallest round trip the design supports is
therefore ``SEC_ALIGN_OFFSET`` symbols for the latest pair. The same depth
serves both rates.

Residual::

    r_p(j) = sat16((t_p(j) * 2^9 - R_p(j) + 2^7) >>> 8)     (Q13.3)

In the THP build the sample is aligned to the 16 fraction bits of the
replica and the shift grows by five, which gives the same Q13.3 residual::

    r_p(j) = sat16((t_p(j) * 2^14 - R_p(j) + 2^12) >>> 13)  (Q13.3, THP build)

FFE
~~~

``FFE_PRE`` is 8, so tap 8 is the main tap and taps 0 to 7 are
precursors::

    y_p(n) = sat24((sum_{k=0}^{31} F_p[k] * r_p(n + 8 - k) + 2^3) >>> 4)

DFE, FEXT and slicer (DFE build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``â_q(n)`` is the level of decision n of pair q (0 before the first
decision after reset, and for a decision held after reset, see `Latency`_)::

    dfe_p(n)  = sum_{k=1}^{24} B_p[k-1] * â_p(n - k)
    fext_p(n) = sum_{q != p} sum_{l=2}^{17} X_pq[l-2] * â_q(n - l)
    z_p(n)    = y_p(n) - dfe_p(n) - fext_p(n)            (Q15.14, exact)

The slicer decides on the constellation the sequencer selects (PAM16 in IDLE
and TRACK, PAM2 in EQUALIZE)::

    PAM16: index = clamp((z >>> 15) + 8, 0, 15)
    PAM2:  index = 12 if z >= 0 else 3           (levels +9 and -9)
    soft   = sat16((z + 2^5) >>> 6)               (Q8.8)
    e      = sat16(soft - â * 2^8)                (Q8.8)

Here â is the level a of the index, except for a held decision, whose â is 0
and whose error is therefore its soft value.

A build must have ``SEC_ECHO_TAPS + SEC_SWAP_LEAD + SEC_FFE_PRE - 1`` at
least ``SEC_DFE_TAPS``, which every useful size meets.

PAM16 thresholds are the even integers, and a value on a threshold goes to
the level above. The PAM2 levels are ±9, the odd levels whose power is
closest to that of PAM16.

Modulo slicer and unfolded decisions (THP build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The THP build has no DFE. The partner's precoder has already taken the
postcursors off modulo 32, so after the FFE we see the unfolded sequence
``u = a + 32 * k`` plus noise, and the slicer folds it back into the PAM16
range. ``u_q(n)`` is the unfolded decision n of pair q (0 before the first
decision after reset, and for a decision held after reset, see `Latency`_)::

    fext_p(n) = sum_{q != p} sum_{l=2}^{17} X_pq[l-2] * u_q(n - l)
    z_p(n)    = y_p(n) - fext_p(n)                     (Q16.14, exact)

On PAM16 the fold brings z into the range -16 to 16 with the modulo count
k, which saturates at -2 and 2. Decisions, soft value and error are then
taken on the folded value f::

    k      = clamp((z + 2^18) >>> 19, -2, 2)
    f      = z - k * 2^19                          (Q16.14)
    index  = clamp((f >>> 15) + 8, 0, 15)
    a      = 2 * index - 15
    u      = a + 32 * k
    soft   = sat16((f + 2^5) >>> 6)                 (Q8.8)
    e      = sat16(soft - a * 2^8)                  (Q8.8)

A value on a fold boundary goes up, as a value on a PAM16 threshold does.
So z = 16 folds to f = -16 with k = 1 (a = -15, u = 17), while z = -16 stays
with k = 0. With k inside its limits f lies from -16 to 16 - 2^-14. Past the
limits k stays at -2 or 2, f is left outside that range, and the PAM16 clamp
gives index 0 or 15. The soft value and the error come from that f by the
same formulas and saturate only where sat16 clips. For example, z = 17.5
gives k = 1, f = -14.5, a = -15, u = 17, a soft value of -14.5 and an error
of 0.5, and z = 100 gives k = 2, f = 36, a = 15, u = 79 and an error of 21.

A PAM2 decision (EQUALIZE and EXCHANGE, see `What the state drives`_) is
not folded, because the partner's precoder is still off and its symbols
carry no modulo. It subtracts the training feedback term of the next
section and takes k = 0::

    z_p(n) = y_p(n) - fext_p(n) - tfb_p(n)         (Q16.14, exact)
    f      = z,  k = 0
    index  = 12 if z >= 0 else 3                   (a = 9 or -9, u = a)

with soft value and error from f by the formulas above.

``m_decision`` carries the folded decision (the index of a and the soft value
of f) and ``slc_error`` carries e. ``dec_level`` carries u, which feeds
the level tables of lags 2 and 3, their FEXT regressors in sec_adapt and
sec_fext_rebuild, whose operand o feeds sec_fext and the other FEXT
regressors. The timing detector will take u as well, and is specified with
its unit.

The formula for ``fext_p(n)`` above holds wherever the operand of the
next sections is 32 u, and `FEXT on the rebuilt partner sequence (THP build)`_
gives the general one. The level tables of lags 2 and 3 hold the same eight
odd multiples ``X * a`` as in the DFE build, and the short-lag term ``X * u``
is the table entry for a plus ``X * 32 * k``, which the slicer forms from the
entry for a = 1 (X itself) shifted left by five or six bits and negated for a
negative k. Decisions keep the latency of `Latency`_.

Training feedback filter (THP build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both ends of a link are this block, so each end computes the precoder set
that its partner needs, from its own receiver. The partner's precoder is
cleared at INIT and sends plain PAM2 through EQUALIZE. In EQUALIZE and
EXCHANGE our receiver runs a 24-tap feedback filter on its PAM2 decisions
behind the FFE, with coefficients ``Q_p[k-1]`` (Q4.14, k from 1 to
``SEC_THP_TAPS``), adapted like a DFE. The postcursors that it learns to
cancel are exactly the ones the partner's precoder must take off, so at the
end of EQUALIZE the set Q, in the precoder's coefficient format, is the
partner's precoder set. With ``b_p(n) = 9`` if ``u_p(n) >= 0`` and -9
otherwise (so +9 before the first decision after ``reset``)::

    tfb_p(n) = sum_{k=1}^{24} Q_p[k-1] * b_p(n - k)      (exact)

The sign of every decision is used, also of decisions from before EQUALIZE,
so the first 24 decisions of EQUALIZE see the signs of the PAM16 decisions
that preceded them. ``9 * Q`` is an 18-bit value shifted by three and added
to itself, so the filter has no multiplier. The terms enter the slicer in
the cycles of the DFE build's taps: tap 1 uses Q as it stands in cycle
``T0(n + 8) + 9``, tap 2 in ``T0(n + 8) + 8``, taps 3 and 4 in
``T0(n + 8) + 7``, and tap k from 5 on in ``T0(n - k + 8) + 11``. Tap 1
closes in one cycle as a choice between the two candidates ``z ± 9 * Q_p[0]``,
which the sign of the registered previous decision selects.

The filter adapts as given in `Adaptation`_ and only in EQUALIZE. INIT
clears it together with the live precoder. From the second cycle of
EXCHANGE the set holds the value of the last EQUALIZE update and does not
change until the next INIT. The set is read over the management port in the
live window (offset ``0xD80``, see `Address map`_). ``STATUS.SET_READY`` and
``IRQ_STATUS.SET_READY`` flag it as `Exchange and link-wide TRACK entry
(THP build)`_ gives.

FEXT on the rebuilt partner sequence (THP build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In TRACK the through path carries ``u = (1 + B) v``, where v is the
partner's precoded sequence and B its precoder set, but FEXT couples the
partner's line signal v. A FEXT filter on u has to learn ``F / (1 + B)``,
whose tail runs past the last lag. The partner's set B of pair q is the
training feedback set ``Q_q`` that we computed ourselves, so we rebuild the
partner's v from our own decisions with the precoder recursion.

Decision n is a TRACK decision if the state is TRACK in cycle
``T0(n + 8) + 10``, the cycle in which the slicer picks its constellation.
For a TRACK decision::

    w_q(n) = mod32(u_q(n) - sum_{k=1}^{24} Q_q[k-1] * w_q(n - k))    (Q5.5)

computed exactly in Q5.19 and truncated to Q5.5 before the modulo, as
`Transmit`_ computes v. Every other decision has ``w_q(n) = 0``, and so does
a decision before the first one after ``reset``, so the recursion enters
TRACK with a history of zeros after any phase longer than 24 decisions. Taps
2 to 24 are used as they stand in cycle ``T0(n + 8) + 10`` and tap 1 in
``T0(n + 8) + 11``, which in TRACK is the frozen set.

The rebuilt operand ``o_q(n)`` (Q7.5, 13 bits) is ``w_q(n)`` for a TRACK
decision and ``32 * u_q(n)`` otherwise. Before TRACK the partner's precoder
is cleared and its line carries the level itself (EQUALIZE and EXCHANGE),
or we hold no set to rebuild with (IDLE with a set loaded over the
management port), so FEXT keeps working on u there.

Lags 2 and 3 stay level tables on u, and lags 4 to 17 take o::

    fext_p(n) = sum_{q != p} ( sum_{l=2}^{3} X_pq[l-2] * u_q(n - l)
                + sum_{l=4}^{17} (X_pq[l-2] * o_q(n - l) + 2^4) >>> 5 )
    z_p(n)    = y_p(n) - fext_p(n)                     (Q16.14, exact)

Each product on o is rounded back to the 14 fraction bits of the slicer,
which is exact for ``32 * u``, and fits 26 bits (Q12.14). The tail of lags
5 to 17 fits 30 bits (Q16.14) as before. The timing detector keeps u.

The short lags can stay on u because ``u_q(n - l)`` differs from
``w_q(n - l)`` only by the partner's feedback ``sum_k Q_q[k-1] * w_q(n - l - k)``,
which lies on lags from ``l + 1`` on. Level tables on u at lags 2 and 3 and
taps on w from lag 4 therefore cover the same signals as 16 taps on w, except
for the feedback that falls past lag 17, and adaptation finds the
coefficients that do it. Moving the first lag to 4 instead would drop the
strongest FEXT lags altogether.

Lag 4 is the first that w reaches. ``u_q(n)`` leaves the slicer in cycle
``T0(n + 8) + 11``, the recursion closes through tap 1 in that cycle as the
precoder does, with taps 2 to 24 summed in carry-save form one cycle ahead,
and ``o_q(n)`` is registered in ``T0(n + 8) + 12``. Its product with a
coefficient takes one more cycle, and the last FEXT add of the slicer is its
second stage in ``T0(n + 8) + 9``. At 400 MBd ``o_q(n - 4)`` is registered
in ``T0(n + 8) + 8``, just in time for a product register.

.. list-table::
   :header-rows: 1

   * - Lags
     - Built as
     - Coefficient used for decision n as it stands in cycle
   * - 2
     - level table on u, as in `Modulo slicer and unfolded decisions (THP build)`_
     - ``T0(n + 8) + 8``
   * - 3
     - level table on u
     - ``T0(n + 8) + 7``
   * - 4
     - three product registers per victim, added in the second stage
     - ``T0(n + 8) + 8``
   * - l from 5 to 17
     - transposed chain over the three aggressors, its head entering the
       second stage
     - ``T0(n - l + 13) + 7``

At 200 MBd the operand waits four cycles before the lag 4 products and five
before the chain, so both keep the cycles of the table at either rate. The
table holds in every state, TRACK or not.

A FEXT update of lag 4 or later takes ``X_ps[l-2] += d * Δ(o_q(n - l))``
with P = 15 (one operand LSB of 2^-5 on one live LSB). Lags 2 and 3 take
``Δ(u_q(n - l))`` with P = 20 as in the DFE build. The groups, the window
index, the update timing and the swap at decision M are unchanged. Group 0,
for example, updates lag 2 on u and lag 10 on o in the same update.

Both entries of a group update take the same dither word ρ, so an entry on
u uses ``ρ mod 2^(s - 20)`` and an entry on o ``ρ mod 2^(s - 15)`` of it. A
FEXT word of this build is used, and advances by its 19 steps, in every
update with ``15 < s < 31``, whatever lags its group holds. We form the u
entry as the operand 32 u with the dither word shifted up by five bits, which
gives the same step, so one adder per entry serves both kinds.

These unit boundaries differ from the DFE build. Everywhere else in
`Unit boundaries`_ the THP build reads v for a transmit symbol and u for a
decision.

.. list-table::
   :header-rows: 1

   * - Signal
     - DFE build
     - THP build
   * - ``txh_echo_sym``, ``txh_next_sym``, regressor reads
     - 5 bits per symbol, a
     - 10 bits per symbol, v
   * - ``echo_replica``, ``next_replica``
     - 4 x 31 bits, 12 x 29 bits
     - 4 x 36 bits, 12 x 35 bits
   * - ``fext_tail``
     - 4 x 28 bits in ``T0(n + 8) + 8``
     - 4 x 30 bits in ``T0(n + 8) + 9``
   * - ``fext_lag4`` (sec_fext to sec_slicer)
     - zero
     - lag 4 products ``(X_pq[2] * o_q(n - 4) + 2^4) >>> 5``, 12 x 26 bits in
       ``T0(n + 8) + 9``
   * - ``fext_table``
     - lags 2 to 4
     - lags 2 and 3, lag 4 entries zero
   * - sec_fext input
     - ``dec_valid``, ``dec_level`` in ``T0(n + 8) + 11``
     - ``o_q(n)`` from sec_fext_rebuild in ``T0(n + 8) + 12``, 4 x 13 bits,
       also to sec_adapt
   * - ``train_set`` (sec_slicer to sec_fext_rebuild)
     - zero
     - the live training feedback set Q of every pair, 4 x 24 x 18 bits
   * - ``dec_level``
     - 4 x 5 bits, â
     - 4 x 8 bits, u
   * - ``dfe_init``, ``dfe_upd_*``
     - act on the live DFE
     - act on the training feedback filter, updates only from EQUALIZE

Transmit
~~~~~~~~

In the DFE build ``m_txdac`` carries ``a * 32`` (the level in Q5.5). In the
THP build it carries the precoded value::

    v_p(m) = mod32(a_p(m) - sum_{k=1}^{24} P_p[k-1] * v_p(m - k))

computed exactly in Q5.19 and truncated to Q5.5 before the modulo. The modulo
maps to the range -16 to 16 - 1/32 by dropping the high bits. Nothing in the
precoder can saturate. Every product and the sum are exact in Q5.19, and
the hardware keeps them modulo 2^24, which holds every bit from 2^-19 up to
the sign of v. A sum taken modulo 2^24 and then modulo 32 equals the exact
sum modulo 32, so an intermediate wrap never changes v, and a wider
accumulator would only carry bits that the modulo drops.
``IRQ_STATUS.OVF_THP`` therefore reports the training feedback filter
instead, whose coefficient update can saturate. A quiet beat sends
v = 0, and 0 enters the precoder history. ``reset`` clears that history, so
``v_p(m - k)`` reads 0 for a beat before the first one after ``reset``.

The precoder sums taps 2 to 24 one cycle ahead of the loop through tap 1.
``v_p(m)`` therefore uses tap 1 as it stands in cycle ``T0(m) + 2`` and taps 2
to 24 as they stand in ``T0(m) + 1``. At a precoder swap every tap of
``v_p(S)`` is new. ``thp_init`` in cycle c clears the live precoder at the end
of c, so the beat with ``T0(m) + 1 = c`` takes taps 2 to 24 from the old set
and a zero tap 1, and every later beat sees zero taps. The receive path of the
THP build is given in `Modulo slicer and unfolded decisions (THP build)`_.

Latency
-------

Decision n leaves on ``m_decision`` in cycle::

    T0(n + SEC_FFE_PRE) + SEC_LAT_CYCLES          (SEC_LAT_CYCLES = 12)

at both rates and for every bulk delay setting. It is 12 cycles plus the 8
precursor symbols, within the required 14 cycles plus the precursor span.
The impulse test measures it on the deskewed symbol. ``m_decision_valid``
follows ``s_sample_valid`` by exactly ``SEC_LAT_CYCLES`` cycles, so at 200 MBd
it alternates like the input. The beat that follows sample beat j carries
decision j - 8, so the first eight beats after ``reset`` carry no decision
and their values are undefined. Beat 0 is the first cycle with
``s_sample_valid`` high after ``reset`` falls, and no ``m_decision`` or
``m_txdac`` beat for a beat taken before ``reset`` rose leaves after cycle r
of the reset table above.

Decisions whose index is below ``SEC_FLUSH`` (``SEC_ECHO_TAPS`` + 192, 512
at full size) after ``reset`` are computed from unreset chain registers and
need not match the model. From ``SEC_FLUSH`` on they match exactly.

The slicer holds every decision whose index is below ``SEC_FLUSH - L``
after ``reset``, where L is the longest lag of its feedback terms, the
larger of ``SEC_DFE_TAPS`` (``SEC_THP_TAPS`` in the THP build) and
``SEC_FEXT_TAPS + 1``. L is 24 at full size, so decisions 0 to 487 are
held. A held decision shows its index and soft value on ``m_decision`` as
usual, but its level enters every DFE and FEXT term as 0 (``dec_level`` carries
0), and in the DFE build its error is taken against level 0. The training
feedback filter of the THP build takes a held decision as the positive
level. The MSE average takes that error in IDLE. We hold these decisions
because they are sliced from unreset chain registers, and in gate-level
simulation a power-up value that reached the feedback loops would stay
there, since a zero coefficient times an unknown level is unknown. No term
of a decision from ``SEC_FLUSH`` on reaches back to a held one.

Coefficient banks and the swap
------------------------------

Every filter has two banks of 18-bit coefficients, live and shadow. The live
bank drives the taps and is written only by adaptation and initialization;
its coefficients carry ``SEC_GUARD_W`` guard bits below the 18, which the
taps and the management port do not see. The shadow bank is written only over
the management port. Storage is not reset.

A swap exchanges the two banks of one class: receive (echo, NEXT, FEXT, FFE,
DFE and their level tables), precoder (THP build), or both. After a swap the
shadow window reads the 18-bit values that were live, and the new live
coefficients start with zero guard bits.

The swap is requested by writing ``CMD`` with ``SWAP`` set and a nonzero
``SWAP_CLASS``. Let w be e - 3, where e is the cycle in which that write beat
takes effect (w is the cycle it is taken unless it waits behind earlier
reads), and i0 the first beat with ``T0(i0) >= w + 2``. Adaptation freezes at once. The
wavefront starts at beat ``S = i0 + SEC_SWAP_DRAIN`` (16), after the update
pipeline has drained, and every receive filter switches at decision index::

    M = S + SEC_ECHO_TAPS + SEC_SWAP_LEAD           (SEC_SWAP_LEAD = 8)

which is i0 + 344 at full size. Exactly these use the new set: the replica
``R_p(j)`` for ``j >= M``, the FFE output ``y_p(n)`` for ``n >= M``, and the
DFE and FEXT terms of decision ``n >= M``. Everything before uses the old set
throughout. In a transposed chain the product of tap k for output j is formed
k symbols early, so tap k exchanges its banks when it forms its product for
output M, and the exchange runs across the chain as a wavefront.

The precoder class switches at one symbol: ``v_p(m)`` for ``m >= S`` (beat
index of ``s_txsym``) uses the new taps and every earlier one the old.

``STATUS.SWAP_PENDING`` is high from the cycle after w until the cycle in
which decision M is presented on ``m_decision``. In that cycle it falls and
``IRQ_STATUS.SWAP_DONE`` reads 1, and ``irq``, if enabled, rises in the next
cycle. In the DFE build a swap of class 2 is accepted, exchanges nothing
and ends like a precoder swap, and class 3 acts as class 1. A precoder-only swap ends when beat S has
been taken by the precoder, in cycle ``T0(S) + SEC_TXDAC_LAT``.

The swap has sole use of coefficient storage while it runs. Adaptation
resumes after it unless frozen for another reason. Level tables of the DFE
and FEXT short lags belong to the bank and are exchanged with it, so no
decision mixes table and coefficient from two sets.

In the THP build a precoder swap can also be armed, with ``CMD.ARM`` in
EXCHANGE, to act at the first beat of TRACK. It is then a precoder-only
swap with its own start. With L the last beat of EXCHANGE and TRACK entered
(see `Exchange and link-wide TRACK entry (THP build)`_), ``S = L + 1``,
``STATUS.PRECODER_ARMED`` falls and ``STATUS.SWAP_PENDING`` rises in cycle
``T0(L) + 1``, the first cycle of TRACK, ``swap_mark`` marks beat S, and the
swap ends in cycle ``T0(S) + SEC_TXDAC_LAT`` as above, with
``IRQ_STATUS.SWAP_DONE``. Everything that holds while ``SWAP_PENDING`` is
high holds for it too, so adaptation is frozen for those few cycles. A
window write judged before the swap starts, in ``T0(L)`` or earlier, is
written unless it is refused, even when it takes effect after ``T0(L) + 1``.
A receive window write reaches a bank that this swap leaves alone. The
shadow precoder window refuses writes while the swap is armed, so a write
to it is judged before the ``ARM`` and takes effect in ``T0(L) + 1`` at the
latest. The swap takes such a write at both rates, so the live word holds
the written value afterwards and the shadow word reads what was live. For
example, with the shadow word at ``0x2D15`` reading ``0x001B0`` and its
live word ``0x00000``, a write of ``0x1F092`` to ``0x2D15`` taken in
``T0(L) - 2`` and the ``ARM`` taken in ``T0(L) - 1`` leave the live word
reading ``0x1F092`` and the shadow word ``0x00000``, and ``v_p(S)`` is
precoded with ``0x1F092``.

Start-up sequence
-----------------

``train_state`` and ``STATUS.TRAIN_STATE`` take these values:

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - What runs
   * - 0
     - IDLE
     - no adaptation, PAM16 slicer, transmit follows the PCS
   * - 1
     - INIT
     - live cancellers, FEXT and DFE cleared, FFE set to ``FFE_INIT`` at the
       main tap, precoder cleared, then a flush
   * - 2
     - CANCEL
     - own turn: we transmit, the partner is silent, echo and NEXT adapt on
       the residual
   * - 3
     - QUIET
     - the partner's turn: ``m_txdac`` and the transmit history carry 0, no
       adaptation
   * - 4
     - EQUALIZE
     - partner sends PAM2, the slicer decides PAM2, the FFE main tap alone
       adapts in the gain gears, then FFE, DFE and FEXT adapt, cancellers
       track, the timing loop acquires in slave mode
   * - 5
     - TRACK
     - PAM16 (modulo PAM16 in the THP build), everything tracks
   * - 6
     - EXCHANGE
     - THP build only: the partner still sends PAM2, the slicer decides PAM2
       with the frozen training feedback set, software carries the set
       across the link, no adaptation

Two linked ports each need a turn with a silent partner. The master
(``CTRL.MASTER`` set) runs INIT, CANCEL, QUIET, EQUALIZE and TRACK, the slave
INIT, QUIET, CANCEL, EQUALIZE and TRACK, so both turns fit before EQUALIZE
and the partner follows the same timeline. The THP build runs EXCHANGE
between EQUALIZE and TRACK. The DFE build never enters it. In slave mode the
timing loop acquires in EQUALIZE, once the equalizers have kept the eye open
for a while, retries there as `Acquisition retries`_ gives, and tracks in
TRACK as `Timing recovery`_ gives. In master mode ``phase_code``
carries ``PHASE_CFG.MASTER_CODE``.

Phases and gears
~~~~~~~~~~~~~~~~

The state register changes only at the end of a cycle, and ``state(t)``
below is the value ``train_state`` shows in cycle t. A phase entered in cycle
P covers the beats with ``T0 >= P``, numbered 0, 1, 2 and so on. It ends
with its beat ``LEN - 1`` and the next state is shown from the cycle after
that beat. LEN is ``8 + SEC_FLUSH`` for INIT, ``CANCEL_LEN`` for CANCEL and
QUIET, ``EQUALIZE_LEN`` for EQUALIZE and ``EXCHANGE_LEN`` for EXCHANGE, read
in the cycle of each beat, and
a LEN of 0 counts as 1. A LEN lowered below the beats already counted ends
the phase at its next beat. TRACK and IDLE do not end by themselves, and a
HALT in IDLE starts IDLE anew.

The gear selects a column of the step table. Each phase has eight gears,
0 to 7, and every gear lasts twice as long as the one before it, so with
steps that halve from gear to gear the step falls roughly as 1/k over the
phase. With L the field ``GEAR_LEN_h`` of the phase's row h (CANCEL 0,
EQUALIZE 1, TRACK 2), as it stands in the first cycle of the phase, gear g
covers the beats b with ``L * (2^g - 1) <= b < L * (2^(g+1) - 1)``, and gear 7
runs to the end of the phase. The gear is 0 in the first cycle of every
phase, and in the cycle after beat b it is the gear of beat b + 1. A slave's
acquisition retry restarts the gears of EQUALIZE (see `Acquisition
retries`_). From the cycle after the retry, b counts the beats from the
first one with ``T0`` after the retry cycle, with the same L, while the
phase length still counts from the first beat of EQUALIZE. For
example, with L = 1,024 gear 1 starts at beat 1,024, gear 2 at 3,072 and gear
7 at 130,048. A later write to ``GEAR_LEN_h`` acts from the next phase with
that row. An L of 0 and the phases without a row (IDLE, INIT, QUIET,
EXCHANGE) keep gear 0.

The gears of EQUALIZE below ``GEAR_LEN_1.GAIN_GEARS`` are its gain gears, in
which only the FFE main tap adapts and the timing loop waits (see `Which
classes run`_ and `Phase detector`_). GAIN_GEARS resets to 0, so EQUALIZE
starts with no gain gear. With GAIN_GEARS at 1 and the reset gear length the
gain gear is gear 0, the first 1,024 beats of EQUALIZE. GAIN_GEARS shares its word with
``GEAR_LEN_1.LEN``, so software that writes the gear length writes GAIN_GEARS
with it and keeps its value in bits 26:24.

In the THP build the partner precodes with the training feedback set as it
stands at the end of EQUALIZE, and nothing refines it in TRACK. Software that
shortens ``EQUALIZE_LEN`` must shorten ``GEAR_LEN_1`` with it, so that
EQUALIZE still reaches the gears with the finest steps.

Entering and leaving training
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the first cycle after ``reset`` the state is IDLE. If ``CTRL.AUTO_START``
is set in that cycle, INIT is shown from the next cycle. A ``CMD.START`` that
acts in cycle e (see `Management port`_) starts INIT in cycle e + 1 from any
state, and a ``CMD.HALT`` that acts in cycle e shows IDLE from e + 1. A START
that meets a running swap acts in the cycle ``SWAP_PENDING`` falls.

The sequencer restarts training itself on a failed check, on divergence and
on a change of ``CTRL.RATE`` while the state is not IDLE. The restart shows
INIT from the cycle after the event if ``CTRL.AUTO_RETRAIN`` is set, and
IDLE otherwise. ``retrain_req`` is high for exactly that first cycle of INIT
or IDLE. The event cycle is the cycle of the phase's last beat for a failed
check, the cycle in which a divergence count or the lock count reaches its
limit, and the
first cycle with the new ``CTRL.RATE`` for a rate change. If
``SWAP_PENDING`` is high in the event cycle, the state stays as it is
(adapting nothing, because the swap freezes adaptation, while beats and the
gear keep counting and no further check or divergence is taken), and the
restart shows from the cycle after the first cycle in which ``SWAP_PENDING``
is low, with ``CTRL.AUTO_RETRAIN`` read in that cycle. A START or HALT that
acts while the restart waits replaces it and gives no ``retrain_req``, and a
START that acts in the cycle the restart would happen wins the same way. The
event bit of a restart that was replaced is still set with the next state. A
HALT and a START in one cycle give IDLE.

On a link the partner must restart with us, and ``retrain_req`` asks the PCS
for that. The block has no PCS input, so the partner's PCS restarts it as
software would, with a ``CMD.START`` at the partner (a ``CMD.HALT`` for a
restart to IDLE). The write can be presented no earlier than the cycle after
``retrain_req``, and taken there it acts three cycles later, so the partner
shows INIT five cycles after us. That is five symbols at 400 MBd and two or
three at 200 MBd, and every later phase of the partner ends as much later.
Reads pending at the partner's management port or a swap running there
delay the START further. When both ports raise ``retrain_req`` in the same
cycle, the PCS writes nothing.

The skew is harmless while it stays below the flight time, the cycles from
a beat sent by one port to the first sample of the other that carries it
(10 on the testbench's line, more by the propagation delay on a real
cable). The last beats of each CANCEL turn then never hear the partner's
next phase, and the monitors taken at the end of CANCEL and EQUALIZE hold
what they would on an exactly aligned link. At TRACK entry the port that
gets there first decides PAM16 on the partner's PAM2 symbols for as many
more beats, which is the same transient as the PAM2 to PAM16 switch itself.

Monitors
~~~~~~~~

The sequencer keeps three leaky averages per pair, each updated with
``A <- A + ((x * 2^8 - A) >>> MSE_CFG.LEAK)`` in signed arithmetic wide
enough that nothing overflows, with LEAK as it stands in the cycle before
the update lands. A carries 8 fraction bits below the sample's LSB, so that
the floor of the shift (``2^(LEAK - 8)`` sample LSBs) stays far below the
residuals the checks must see. The CANCEL check compares the averages with
their fraction bits, and ``MSE_p`` below drops them. All
three are 0 after ``reset`` and in every cycle in which the state is INIT.

.. list-table::
   :header-rows: 1

   * - Average
     - Sample x
     - Taken for
     - Includes it from
   * - ``M_p`` (MSE)
     - ``e_p(n)^2`` (Q16.16)
     - decision n whose error is on ``slc_error`` in a cycle
       ``T0(n + 8) + 12`` whose state is IDLE, EQUALIZE, EXCHANGE or TRACK
     - ``T0(n + 8) + 15``
   * - ``Araw_p``
     - ``(2 * t_p(j))^2`` (Q26.6)
     - sample j with state CANCEL in cycle ``T0(j) + 5``
     - ``T0(j) + 8``
   * - ``Ares_p``
     - ``r_p(j)^2`` (Q26.6)
     - sample j with state CANCEL in cycle ``T0(j) + 5``
     - ``T0(j) + 8``

An update that would land in a cycle whose state is INIT is dropped.
``MSE_p`` reads ``min(M_p >>> 8, 2^24 - 1)`` (Q8.16) and ``SNR_p`` reads the slicer
SNR in dB (Q8.8) against the PAM16 signal power of 85. With L the position
of the leading one of ``MSE_p`` and f the five bits below it (zeros shifted
in where L is below 5)::

    G     = 256 * (L - 16) + round(256 * log2(1 + f / 32))
    SNR_p = min(0xFFFF, max(0, 4939 - ((771 * G) >>> 8)))

and ``SNR_p`` is 0xFFFF when ``MSE_p`` is 0. ``SNR_p`` follows ``MSE_p``
two cycles later, so it reads 0 in the first cycle after ``reset``. Both
registers move with every decision the average takes, so software that needs
a settled value reads them with the line idle.

Checks and events
~~~~~~~~~~~~~~~~~

CANCEL passes if ``Ares_p * 2^CANCEL_CHECK.SHIFT < Araw_p`` for every pair,
and EQUALIZE passes if ``MSE_p < MSE_EQ_THRESH`` for every pair, each with
the values held in the cycle of the phase's last beat. A phase that passes
goes on to the next, and EQUALIZE to TRACK (to EXCHANGE in the THP build).
A failed check sets ``IRQ_STATUS.TRAIN_FAIL`` and restarts as above. The
end of EXCHANGE is checked as the next section gives.

The CANCEL check cannot ask for the 45 dB the cancellers reach by the end of
start-up, because the residual carries the ADC noise and CANCEL starts cold.
Its reset SHIFT of 7 (21.1 dB) sits about 9.5 dB under the worst ratio that
the float twin with the exact step rule reaches at the end of CANCEL from
reset values at full size (30.6 dB on the short cable at 200 MBd). The reset
``CANCEL_LEN`` of 98,304 symbols comes from the same twin. From a cold start
no step removes more than about 1/8,847 of the excess power per symbol, so
CANCEL is limited by its rate and not by the noise, and a shorter turn loses
more than the later phases give back (their filtered slicer error is worth
about 0.4 of a CANCEL symbol on the short cable). The mid and long cables
gain 0.5 to 1.5 dB at 400,000 symbols over a turn of 65,536, and the short
cable stays within 0.5 dB.

In TRACK (the state of cycle ``T0(n + 8) + 15``) each pair counts the
decisions in a row whose update leaves ``MSE_p`` above ``MSE_DIV_THRESH``. The count is kept in the cycle
``T0(n + 8) + 15`` of each decision n the average takes, and is cleared by
one that leaves it at or below the threshold and by leaving TRACK. When a
count reaches ``DIV_COUNT`` (0 counts as 1, and a count already past a
lowered ``DIV_COUNT`` counts as reaching it), ``IRQ_STATUS.DIVERGE`` is set
and the sequencer restarts from the next cycle.

The MSE average is cleared only in INIT, so TRACK starts from the average
that passed the EQUALIZE check, and each divergence count starts at 0 with
the first decision whose cycle ``T0(n + 8) + 15`` has state TRACK. Both
builds reset ``MSE_EQ_THRESH`` (0x00C000, 0.75 level squared) above
``MSE_DIV_THRESH``, because the PAM2 check only has to show an open eye. A
pair that passes EQUALIZE above the divergence threshold counts from the
first decision of TRACK, and the equalizers have ``DIV_COUNT`` decisions to
bring its average to or below the threshold. At the reset leak an average
that enters TRACK at the reset EQUALIZE threshold falls to 0.148 level
squared within about 2,300 decisions on a line of 0.08. Unless one of its
updates brings it there, the count reaches ``DIV_COUNT`` after that many
decisions, which sets ``DIVERGE`` and restarts as above. With ``MSE_EQ_THRESH`` at or below
``MSE_DIV_THRESH`` every pair enters TRACK at or below the threshold and
counts only once TRACK raises its average above it. No register enforces
either order.

``MSE_DIV_THRESH`` and ``LOCK_MSE`` both reset to 0x002600 (0.148 level
squared) in both builds, in the gap between the lines that uncoded PAM16
decisions can hold and the lines they cannot. The PAM16 slicer keeps the
error of an inner level within one level, and the modulo slicer of the THP
build folds every error into one level, so a line whose decisions are mostly
wrong averages only about 1/3 level squared unless its soft values run past
the outer levels. The two sides measure as follows. The start-ups are converted as
``85 / 10^(SNR / 10)`` from the SNR over their last 4,000 decisions, and
the other runs read ``MSE_p``.

.. list-table::
   :header-rows: 1

   * - Line
     - MSE in TRACK (level squared)
     - Measured by
   * - short cable, both rates
     - 0.016 to 0.019
     - ``make test-model_startup_short_400``, ``make test-model_startup_short_200``
   * - mid cable, both rates
     - 0.026 to 0.046
     - ``make test-model_startup_mid_400``, ``make test-model_startup_mid_200``
   * - long cable at 200 MBd
     - 0.059 to 0.073 (0.065 to 0.078 at full size in the THP build)
     - ``make test-model_startup_long_200``, ``make startup-acceptance-thp``
   * - the same lines from loaded sets at 100 ppm, read every 4,096 beats
       of a 65,536-beat TRACK
     - short 0.015 to 0.019 and mid 0.032 to 0.043 at 400 MBd, long 0.055
       to 0.092 at 200 MBd
     - ``make test-top_track_hold_short_400`` and the other hold tests of
       both builds
   * - far end at 2,500 or 5,000 ppm, which the loop cannot follow
     - 0.30 to 0.40 where TRACK ends, and as low as 0.27 on the way in the
       THP build
     - ``make test-top_track_fast_2500_400`` and the other far-end runs,
       ``top_thp_track_fast_2500_400``, ``top_thp_track_lock_loss``
   * - bad set swapped in while tracking
     - 0.32 to 0.34 in the THP build (folded), 104 to 140 in the DFE build
     - the model's replay of the ``top_thp_bad_set_retrain`` and
       ``top_bad_set_retrain`` traces, over the last 2,048 decisions before
       INIT
   * - long cable at 400 MBd, from the loaded set at 100 ppm
     - 0.22 to 0.24 in the THP build (7 % of decisions wrong), 0.51 to 0.68
       in the DFE build (37 % wrong)
     - ``make test-top_thp_track_long_400``, ``make test-top_track_long_400``

The threshold sits near the geometric mean of 0.08 and 0.27, about 2.6 dB
from each. At the reset ``MSE_CFG.LEAK`` of 10 the average has a time
constant of 1,024 decisions and the variance of a plain mean over about
2,000, so its standard deviation is the spread of ``e^2`` divided by about
45. That is 0.0025 on a Gaussian error of 0.08 level squared and 0.0066 on
an error spread evenly over one level (1/3 level squared), against distances
of 0.07 and 0.12 from the threshold. ``DIV_COUNT`` (4,096) asks for four time
constants in a row above it. Errors that come in bursts spread the average
wider than that. The closest a healthy line came is 0.109 level squared, on
the DFE build's long cable at 200 MBd (the model's replay of
``top_track_hold_long_200``), 1.3 dB under the threshold.

The long cable at 400 MBd is out of reach at reset values in both builds.
The link trains and enters TRACK, and each attempt ends by divergence with
``irq``, so software sees the line fail and lowers the rate. In the DFE
build that line cannot be held at any setting, because about one PAM16
decision in six is wrong there even with the frozen MMSE set, and the DFE
feeds them back. The THP build has no error propagation, and on a long line
(whose length the echo snapshot gives) software raises both ``LOCK_MSE`` and
``MSE_DIV_THRESH`` to 0x004C00 (0.297 level squared). The line then holds
TRACK with its SNR within 0.5 dB of the float twin (25.5 to 25.9 dB in
``top_thp_track_long_400``), and the PCS's decoder, which sees the line's
true error rate, judges the link.

A slave also gives up on a timing loop that does not lock. In TRACK with
``CTRL.MASTER`` clear, the sequencer counts the beats in a row whose cycle
``T0(m)`` shows ``timing_lock`` low. A beat with ``timing_lock`` high clears
the count, and so does every cycle whose state is not TRACK or whose
``CTRL.MASTER`` is set. When the count reaches ``LOCK_LIMIT`` (a count
already past a lowered limit counts as reaching it), ``IRQ_STATUS.DIVERGE``
is set and the sequencer restarts from the next cycle, as for the MSE count.
A ``LOCK_LIMIT`` of 0 turns the lock count off.

The lock count catches a lost loop that the MSE count might miss on a line
near the threshold, because a loop that follows its line locks after one
wait of ``SEC_TIMING_LOCK_WAIT`` decisions, and one that cannot follow never
locks (see `Lock detector`_). The reset limit of 32,768 symbols is eight
waits.

``TRAIN_FAIL``, ``DIVERGE`` and ``TRAIN_DONE`` (set on entering TRACK) read 1
in ``IRQ_STATUS`` from the second cycle of the state that follows the event.

What the state drives
~~~~~~~~~~~~~~~~~~~~~

A beat m is quiet, and carries level 0 into ``m_txdac`` and the transmit
history, if ``CTRL.QUIET`` is set or the state is QUIET in cycle ``T0(m)``.
Decision n is taken on the PAM2 constellation if the state is EQUALIZE or
EXCHANGE in cycle ``T0(n + 8) + 10``, and on PAM16 otherwise. In the THP
build a PAM2 decision subtracts the training feedback term and is not
folded, and a PAM16 decision is folded by the modulo slicer without it, so
our modulo slicer takes over at the decision of the first beat of TRACK.
The partner's first precoded symbol reaches us one line delay later, and
the decisions in between are as wrong as those at the PAM2 to PAM16 switch
of the DFE build. The sequencer's share in adaptation (which classes run,
their steps, the error source and the initialization writes) is given in
`Adaptation`_.

Exchange and link-wide TRACK entry (THP build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both ends of a THP link need the set that the other computed. EQUALIZE
ends, if its check passes, in EXCHANGE, which lasts ``EXCHANGE_LEN`` beats.
From the second cycle of EXCHANGE the training feedback set is final,
``STATUS.SET_READY`` reads 1 and ``IRQ_STATUS.SET_READY`` reads 1 (the
event is taken in the first cycle of EXCHANGE, like ``TRAIN_DONE``).
In the THP build ``STATUS.SET_READY`` reads 1 in every cycle whose previous
cycle has the state EXCHANGE or TRACK, and in the DFE build it reads 0.
Software then does this at each end:

#. reads the set of 96 words from the live window at ``0xD80``,
#. hands it to the partner's software (the PCS's coefficient exchange,
   outside the block), which writes it into the partner's shadow precoder
   window and arms the partner's swap with ``CMD.ARM``,
#. sets ``LINK.PARTNER_ARMED`` once the partner reports its swap armed.

TRACK entry is decided at the last beat L of EXCHANGE, in cycle ``T0(L)``,
the same way at both ends. If ``STATUS.PRECODER_ARMED`` and
``LINK.PARTNER_ARMED`` are both set in that cycle, TRACK is shown from
``T0(L) + 1``, ``TRAIN_DONE`` is set as usual and the armed swap starts as
`Coefficient banks and the swap`_ gives, so ``v_p(m)`` carries the
partner's set from beat ``L + 1``. Otherwise the end of EXCHANGE counts as
a failed check: ``IRQ_STATUS.TRAIN_FAIL`` is set, the sequencer restarts
with ``retrain_req``, and the partner, taken along by its PCS, restarts five
cycles later, as `Entering and leaving training`_ gives. For example, if one
end's software arms late, that end fails its own check for want of its own arm and the other
for want of ``PARTNER_ARMED``, and both train again from INIT.

``CMD.ARM`` judged in cycle w (see `Management port`_) and accepted sets
``STATUS.PRECODER_ARMED`` from w + 1. The armed swap takes the shadow
precoder bank with every write to it that was accepted, and while it is
armed the shadow precoder window refuses writes. ``PRECODER_ARMED`` is cleared at the
end of every cycle in which the state is INIT or IDLE, so a retrain, a rate
change, a HALT or a failed check cancels an armed swap that has not started,
and at the end of cycle ``T0(L)`` when the swap starts.
``LINK.PARTNER_ARMED`` is cleared at the end of every cycle in which the
state is INIT, and a write that takes effect in such a cycle is lost.

In EXCHANGE nothing adapts (EXCHANGE has no row in the step table), the
partner still sends PAM2 and our decisions are PAM2 with the frozen training
feedback set. The timing loop runs and the first precursor hold applies as
in EQUALIZE (see `Timing recovery`_), so a slave keeps its phase through the
exchange. The MSE monitor takes the EXCHANGE errors, and divergence is
counted only in TRACK.

Adaptation
----------

Adaptation is sign-error LMS. Every update has an error sign and a step
from the step table, and is decided by the adapter in one cycle, its
decision cycle G, from the values that every control signal holds in G. The
cycle in which an update lands and the cycle in which each tap uses its live
coefficient are fixed below, so the reference model can follow adaptation
exactly.

Errors and directions
~~~~~~~~~~~~~~~~~~~~~

``sgn(x)`` is +1 for ``x >= 0`` and -1 otherwise. With d the error sign and
Δ the step of an update, the live coefficients (24 bits with guard bits)
change as follows, each result saturated to 24 bits:

.. list-table::
   :header-rows: 1

   * - Filter
     - Error index
     - d
     - Change
   * - echo of pair p, tap k
     - sample j
     - ``sgn(ef_p(j))``
     - ``E_p[k] += d * Δ(a_p(j - 8 - A_p - k))``
   * - NEXT path 3p+s, tap k
     - sample j
     - ``sgn(ef_p(j))``
     - ``N_ps[k] += d * Δ(a_q(j - 8 - A_p - k))``, q aggressor s of p
   * - FEXT path 3p+s, lag l
     - decision n
     - ``sgn(e_p(n))``
     - ``X_ps[l-2] += d * Δ(â_q(n - l))``
   * - FFE of pair p, tap k
     - decision m
     - ``sgn(e_p(m))``
     - ``F_p[k] -= d * Δ_F(m + 8 - k)``
   * - DFE of pair p, tap k
     - decision m
     - ``sgn(e_p(m))``
     - ``B_p[k-1] += d * Δ(â_p(m - k))``
   * - training feedback of pair p, tap k (THP build)
     - decision m
     - ``sgn(e_p(m))``
     - ``Q_p[k-1] += d * Δ(b_p(m - k))``

A canceller error ``ef_p(j)`` is the residual ``r_p(j)`` when the state is CANCEL in
the update's decision cycle, and otherwise the slicer error, filtered if
``CTRL.FILTERED_ERROR`` is set in that cycle::

    eq_p(n) = sat8(e_p(n) >>> 4)                 (Q4.4)
    Fq_p[m] = sat8((F_p[m] + H) >>> S)           (8 bits)
    ef_p(j) = sum_{m=0}^{31} Fq_p[m] * eq_p(j - 8 + m)     filtered
    ef_p(j) = e_p(j)                                       plain

with S the field ``FILT_CFG.SHIFT`` and H equal to ``2^(S-1)``, or 0 when S
is 0. ``F`` is a live FFE coefficient (its upper 18 bits, Q3.15) as it
stands in cycle ``T0(j + 31) + 13``. While a receive swap's wavefront runs,
the live coefficient of a tap is the bank that the tap uses for the output
it forms in that cycle. S is read one cycle earlier, in
``T0(j + 31) + 12``, because the field passes a register before it reaches
the 128 taps. The
FFE of a converged line has its main tap near ``FFE_INIT`` and its other
taps well below it, so S is chosen to keep the main tap inside the 8-bit
range with room to grow while the small taps keep a few bits (the reset
value 7 maps the INIT value 0.25 to 64 and saturates at 0.5). ``eq`` of a
decision before the first after ``reset`` is 0. A build with fewer FFE taps sums m from 0 to
``SEC_FFE_TAPS - 1`` over ``eq_p(j - SEC_FFE_PRE + m)`` and keeps every
cycle of the full size. Only the sign of ``ef`` is used, so the 8-bit products lose
nothing that matters. ``ef`` is the true gradient of the slicer error with
respect to a canceller tap, so the cancellers stay converged whatever the
FFE looks like. The plain error aligned with the main tap is not enough.
With FFE taps 0.6, 1, 0.6 around the main tap the response is negative near
half the symbol rate, and canceller tap errors that alternate in sign grow
instead of decaying.

The slicer error of decision n is an odd level away from zero only while
the partner is silent, so FEXT, FFE and DFE have shift 31 in the CANCEL row
of the step table after ``reset``. In the THP build the canceller regressor
is the precoded value v, and the FEXT regressor is the unfolded decision u at
lags 2 and 3 and the rebuilt operand o from lag 4 on (see `FEXT on the
rebuilt partner sequence (THP build)`_).

Steps
~~~~~

The step of a class c is set by its shift s, the field ``GEARg`` of
``STEP_c_h_0`` for gears 0 to 3 and of ``STEP_c_h_1`` for gears 4 to 7, with h
the row of the state (CANCEL 0, EQUALIZE 1, TRACK 2) and g the gear, both as
they stand in the cycle the shift is taken. IDLE, INIT and QUIET
have no row and their shift is 31. A shift of 31 stops the class: it makes
no update at all. Otherwise the step is a change of ``2^-s`` times the
regressor's value, rounded to the live coefficient's LSB with a dither so
that its expectation is exact::

    Δ(x) = x * 2^(P - s)                       if s <= P
    Δ(x) = (x + (ρ mod 2^(s - P))) >>> (s - P)  if P < s < 31

where x is the regressor as an integer and P puts one regressor LSB on one LSB
of the live coefficient: 17 for echo and NEXT (12 in the THP build, whose
regressor is the precoded value with 5 fraction bits), 20 for FEXT, DFE and
the training feedback filter (15 for FEXT lags from 4 in the THP build),
and 18 for the FFE, whose regressor is the residual (Q13.3). ρ is the dither
word of the updater, defined below. Plain truncation of ``(x * 2^P) >>> s``
would move a tap by 0 for every positive regressor and by -1 LSB for every
negative one whenever s exceeds P by more than the regressor's magnitude, so
the finest steps would add a bias instead of a small step. With the dither
every step the table can select moves a tap by the right amount on average,
and the deviation of a single update is below one live LSB.
With ``STEP_RULE.ENABLE`` set the echo and NEXT steps follow `Canceller
steps`_ instead, with the table entry as their cap.

The FFE forms its steps when a residual enters its update history, so::

    Δ_F(i) = 0                                              if s_FFE = 31
    Δ_F(i) = Δ(r_p(i)) with P = 18 and the FFE dither word    otherwise

with ``s_FFE`` the FFE shift in cycle ``T0(i) + 5``, while the FFE update
itself runs only if the FFE shift is not 31 in its decision cycle.

Canceller steps
~~~~~~~~~~~~~~~

With ``STEP_RULE.ENABLE`` set, the echo and NEXT steps of victim pair p
follow the weighted least-squares rate. A tap whose n-th update sees an error
of RMS σ(n) is best served by the step ``sqrt(π/2) / (σ(n) * σx² * W(n))``,
with σx² the symbol variance and W(n) the sum of ``1 / σ(k)²`` over its
updates so far. We keep both factors as logarithms in quarter bits, one set
per victim pair, shared by the echo chain of p and the three NEXT paths into
p because all four adapt on ``ef_p``. The step table entry of the class then
only caps the step, and FEXT, FFE and DFE keep the table as before. With
``ENABLE`` clear every step is exactly the one of `Steps`_, and nothing below
changes a coefficient.

A logarithm in quarter bits is taken from the leading one and the two bits
below it. For an integer x > 0 whose leading one is bit L::

    lg(x) = 4 * L + ((4 * x) >> L) mod 4

so bits below bit 0 count as zeros. For example lg(1) = 0, lg(3) = 6,
lg(7) = 11 and lg(48) = 22.

The error power ``S_p`` is ``log2 σ²`` in quarter bits, with σ in units of
one sample LSB at the canceller input (the integer part of ``r_p``). In CANCEL
it comes from the residual average ``Ares_p`` (14 fraction bits), and in the
other states from the MSE average ``M_p`` (24 fraction bits) less the gain of
the pair's FFE, which is taken as its main tap. So the filtered slicer error
is referred back to the canceller input, and one offset serves every cable::

    SC_p = lg(Ares_p) - 56
    SE_p = lg(M_p) - 2 * lg(max(|F|, 1)) + 24
    S_p  = min(80, max(-32, SC_p or SE_p))

F is the upper 18 bits of the live ``F_p[FFE_PRE]`` as a signed integer
(Q3.15, so ``|F|`` is at most 2^17), and while a receive swap's wavefront
runs it comes from the bank that the main tap uses in that cycle. ``SC_p``
is used when the state is CANCEL and ``SE_p`` otherwise. An average of 0 gives ``S_p = -32``, the smallest
value. The range -32 to 80 covers an error power from 2^-8 to 2^20
squared sample LSBs. For example ``Ares_p = 3 * 2^14`` (a residual power of
three squared LSBs) gives lg = 62 and ``S_p = 6``.

The weight ``W_p`` is an unsigned 56-bit accumulator with 28 fraction bits.
Every update of pair p adds ``2^(-S_p / 4)``, formed from the whole and
quarter parts of ``S_p`` as::

    q   = floor(S_p / 4)
    f   = S_p - 4 * q
    I_p = T[f] * 2^(20 - q)          T = 256, 215, 181, 152

in LSBs of ``W_p`` (``T[f]`` is ``2^(-f/4)`` with 8 fraction bits), so
``I_p`` runs from 2^8 (``S_p = -32``) to 2^-20 (``S_p = 80``) and is
exact in the accumulator. ``W_p`` saturates at ``W_CAP * 2^24``, that is at
``W_CAP`` units of 2^-4::

    W_p <- min(W_p + I_p, W_CAP * 2^24)

Reaching the cap is not an overflow and sets no flag. The cap is the step's
floor in a long TRACK and keeps the accumulator's width bounded. Its reset
value stands for a W of 196,608 (3 * 2^16), a little above the 1.25 * 10^5
that the full-size start-ups reach at 400,000 symbols. A cap lowered below ``W_p`` takes effect at the
next addition.

The rule shift of class c (echo 0, NEXT 1) in quarter bits is::

    R_pc = floor(S_p / 2) + lg(W_p) - 112 + OFFSET_c

where ``lg(W_p) - 112`` is ``log2 W_p`` in quarter bits and ``OFFSET_c`` is
the signed field ``STEP_OFFSET.ECHO`` or ``STEP_OFFSET.NEXT``. ``W_p`` counts
every update of the pair, about eight times the W of one tap, and the offset
takes up that factor with the symbol variance and ``sqrt(π/2)``:
``log2(85 / 8) - log2(sqrt(π/2))`` is 3.08 bits, or 12 quarter bits. The
reset value of both fields is 14, because the quarter-bit floors and the
mantissas 8, 7, 6 and 5 make the geared step a little coarser than the exact
rule, and on the short cable at 400 MBd an offset of 14 comes nearest to the
float twin that runs the exact rule per update (12 lands 0.3 to 1 dB under
it, 16 about 2 dB under).

The shift used combines the rule with the table. With t the table shift of
the class (the ``GEARg`` field of `Steps`_):

* t = 31 stops the class, as before.
* Otherwise the shift is ``sh = 4 * t`` if the ``W_p`` it reads is 0 or
  its average is not armed (see below), and ``sh = max(4 * t, R_pc)`` if
  not. So the table entry is the coarsest
  step allowed.
* With ``si = floor(sh / 4)`` and ``f = sh - 4 * si``, a shift si of 31 or
  more makes no update of that class for pair p. Otherwise the regressor is
  scaled by ``m_f = 8, 7, 6, 5`` for f = 0, 1, 2, 3 (about ``8 * 2^(-f/4)``)
  and the step of `Steps`_ applies with ``x * m_f`` in place of x and
  ``si + 3`` in place of s::

      Δ(x) = (x * m_f) * 2^(P - si - 3)                           if si + 3 <= P
      Δ(x) = ((x * m_f) + (ρ mod 2^(si + 3 - P))) >>> (si + 3 - P)  otherwise

P and ρ are those of `Steps`_ and `Dither`_. Such an update uses its dither
word, and advances it by 19 steps, when ``si + 3 > P``. In the THP build
``si + 3 - P`` reaches 21, and ``ρ mod 2^21`` is then ρ itself. Note that a
rule shift equal to a table shift still differs from the table step in its
dither, because the scaled regressor has three more bits.

For example, an echo update in TRACK with ``S_p = 6``, ``W_p = 2^19`` (lg
of the accumulator 188), ``OFFSET_0 = 12`` and a table shift of 17 has
``R_p0 = 3 + 76 + 12 = 91``, so sh = 91, si = 22 and f = 3. In the DFE
build (P = 17) the step is then ``(5 * x + (ρ mod 2^8)) >>> 8``.

For the update of sample j, decided in ``G = T0(j + 31) + 15``, the values
are read in these cycles:

.. list-table::
   :header-rows: 1

   * - Value
     - As it stands in cycle
   * - ``Ares_p``, ``M_p``, ``F_p[FFE_PRE]``, ``W_p``, ``N_A``, ``N_M`` and
       ``MSE_CFG.LEAK``
     - G - 3
   * - ``STEP_OFFSET``
     - G - 1
   * - the state (CANCEL picks ``SC_p``), ``STEP_RULE.ENABLE``, the table
       shift and the conditions of the update
     - G
   * - ``W_CAP``
     - G + 1

The increment of the update decided in G lands at the end of G + 1, so
``W_p`` read in G - 3 holds the increments of the updates decided in G - 5
or earlier. At 400 MBd, for example, the shift of sample j uses a ``W_p``
that holds the updates of samples up to j - 5. The increment of G is taken
from the same ``S_p`` as its shift.

``W_p`` is 0 after ``reset`` and is set to 0 at the end of every cycle whose
state is INIT, which wins over an increment landing in that cycle. The
update decided in G adds its increment if in G the state is CANCEL,
EQUALIZE or TRACK, adaptation is not frozen and the echo table shift is not
31, and if the average it uses is armed. It adds whether ``ENABLE`` is set or not, whatever the NEXT table shift
and si are, and also when the echo update is dropped for a snapshot. A swap,
a freeze and the clip hold freeze adaptation, so they add nothing and leave
``W_p`` as it is, and only INIT and ``reset`` clear it. A retrain therefore
restarts every ``W_p`` from 0 and the first steps of CANCEL from the table.

An average is cleared at INIT and fills with a time constant of
``2^MSE_CFG.LEAK`` samples, and until then it reads far below the error
power. Its increments would then outweigh everything after them, so an
update takes the rule only from an armed average. ``N_A`` counts the samples
that ``Ares_p`` includes as it stands in a cycle (the CANCEL samples since the
last INIT, the same for every pair), and ``N_M`` the decisions that ``M_p``
includes. Each is a 16-bit count that stops at 65,535 and is 0 after
``reset`` and in every cycle whose state is INIT, like the averages. An
average is armed in cycle t if its count in t is at least
``2^MSE_CFG.LEAK``, with LEAK as it stands in t. The update decided in G
reads the arming of the average it would use (``Ares_p`` when the state of G
is CANCEL, ``M_p`` otherwise) in G - 3, with the averages. While that average
is not armed, the update adds nothing to ``W_p`` and its shift is the table
shift, exactly as with ``W_p`` at 0. For example, with LEAK at 10 the first
1,024 samples of CANCEL after INIT take the table steps, and so do the first
1,024 decisions of EQUALIZE, because ``M_p`` takes no error in CANCEL or
QUIET.

Dither
~~~~~~

Every updater has its own 20-bit dither word ρ, the state of a linear
feedback shift register with the polynomial ``x^20 + x^17 + 1``. One step of
the register is::

    ρ <- ((ρ << 1) | (ρ[19] ^ ρ[16])) mod 2^20

A word is used in a cycle in which its updater makes an update (canceller and
FEXT chains, DFE, training feedback filter) or forms a step (FFE) with ``P < s < 31``, and it advances by
19 such steps at the end of that cycle. For a FEXT word of the THP build P is
15 here, whatever lags its group holds. Every entry of a group update, and
every DFE or training feedback tap of a pair, takes the same ρ in one update. ``reset`` loads
updater i with ``(40503 * (i + 1)) mod 2^20``. INIT, a swap and a freeze leave
the words alone. An echo update dropped for the pair under capture leaves that
pair's word alone, and a FEXT group with no lag (fewer than eight FEXT taps)
still uses its word when the chain updates.

.. list-table::
   :header-rows: 1

   * - Updater
     - Index i
   * - echo of pair p
     - p
   * - NEXT path 3p+s
     - 4 + 3p + s
   * - FEXT path 3p+s
     - 16 + 3p + s
   * - FFE step forming of pair p
     - 28 + p
   * - DFE of pair p (DFE build)
     - 32 + p
   * - training feedback filter of pair p (THP build)
     - 36 + p

Nineteen steps renew bits 0 to 18, which cover every ``s - P`` the table can
select, and 19 shares no factor with the register's period of ``2^20 - 1``, so
successive uses run through every nonzero state. Over one period
(``2^20 - 1`` uses) the average of ``Δ(x)`` is then at least ``x * 2^(P - s)``
and less than 2^-20 of a live LSB above it. Twenty steps would keep the words
on a fifth of the states, and in the THP build the finest step of a precoded
value of +2^-5 would never move a tap.

We form a dithered step as ``x >>> k`` plus the carry out of bit ``k - 1`` of
``x + ρ`` (with ``k = s - P``), and that carry enters the coefficient adder as
its carry-in. Above the regressor's own bits the carry depends only on the
regressor's sign and on ρ, so each entry of a group update adds just its
regressor bits to ρ and takes the rest from terms the group shares. In
sec_adapt_group at full size (40 entries, P = 17) the dither adds 2,771 cells
and 303.6 µm², from 21,771 to 24,542 cells and from 2,564.5 to 2,868.1 µm²
(+12 %), and the worst setup slack at 2.5 ns goes from 889 ps to 876 ps, both
from ``make synth UNIT=sec_adapt_group``.

.. list-table:: Step table after ``reset`` (GEAR0 to GEAR7)
   :header-rows: 1

   * - Class
     - CANCEL
     - EQUALIZE
     - TRACK
   * - echo (0)
     - 10, 10, 11, 12, 14, 15, 15, 15
     - 31, 31, 31, 31, 16, 17, 17, 17
     - 17, 17, 18, 19, 19, 20, 20, 20
   * - NEXT (1)
     - 10, 10, 11, 12, 14, 15, 15, 15
     - 31, 31, 31, 31, 16, 17, 17, 17
     - 17, 17, 18, 19, 19, 20, 20, 20
   * - FEXT (2)
     - 31, 31, 31, 31, 31, 31, 31, 31
     - 31, 31, 31, 31, 17, 18, 19, 19
     - 20, 20, 20, 21, 21, 22, 22, 22
   * - FFE (3)
     - 31, 31, 31, 31, 31, 31, 31, 31
     - 20, 20, 20, 20, 19, 21, 23, 23
     - 23, 23, 24, 24, 24, 25, 25, 25
   * - DFE (4)
     - 31, 31, 31, 31, 31, 31, 31, 31
     - 13, 13, 13, 13, 14, 16, 17, 17
     - 17, 18, 18, 18, 19, 19, 19, 19

Which classes run
~~~~~~~~~~~~~~~~~

An update is made only if, in its decision cycle, the state is CANCEL,
EQUALIZE or TRACK, the class shift is not 31, and adaptation is not frozen.
QUIET and EXCHANGE adapt nothing. The training feedback filter of the THP
build uses the DFE class (4), and it is updated where a DFE update would be
made, but only if the state is EQUALIZE in the decision cycle. Adaptation is frozen in cycle t, and
``STATUS.FROZEN`` reads 1, while any of these holds in t:

* ``CTRL.FREEZE`` is set (from the cycle its write takes effect),
* ``STATUS.SWAP_PENDING`` is high,
* ``reset_req`` has been high in this cycle or any earlier cycle since
  ``reset`` (the management slave's drain),
* the clip hold count is not 0.

The clip hold count is loaded with ``CLIP_CFG.HOLDOFF`` at the end of every
cycle with ``ing_valid`` high in which ``ing_clip`` flags a clipped sample on
any pair (``T0(j) + 4`` for aligned index j), and otherwise counts down by
one at the end of every cycle with ``ing_valid`` high until it reaches 0. A clip on
sample j thus freezes every update decided from ``T0(j) + 5`` to
``T0(j + HOLDOFF) + 4``, which covers every update whose error or
regressor holds that sample when HOLDOFF is at least 32. While a snapshot
is captured, updates of the captured pair's echo are dropped as
`Diagnostics packets`_ gives.

EQUALIZE starts by acquiring the gain, so that the PAM2 soft values of every
cable sit at their levels before the other equalizer taps move. An update
whose decision cycle has the state EQUALIZE and a gear below
``GEAR_LEN_1.GAIN_GEARS`` (both as they stand in that cycle) is restricted
as follows:

* an FFE update changes the main tap (tap ``FFE_PRE``) as usual and leaves
  every other FFE tap of the pair as it is,
* DFE, training feedback and FEXT updates are not made,
* echo and NEXT updates follow their step table as usual.

A tap left alone or an update not made sets no overflow bit, and the DFE,
training feedback and FEXT dither words do not advance for it. The FFE still forms and dithers its
steps as `Steps`_ and `Dither`_ give, because step forming does not depend on
the tap. INIT, the first precursor hold and a swap act on every tap as
usual. With GAIN_GEARS at 0 no gear is a gain gear and every class runs as
its step table gives. With ``GEAR_LEN_1.LEN`` at 0 EQUALIZE keeps gear 0, so
any GAIN_GEARS above 0 keeps the whole phase in the gain gears.

The long cable at 400 MBd needs about twice the main tap of the short one,
and with a soft value far under its level the error sign follows the
decision, which drives the first feedback tap the wrong way and keeps the
eye shut. A soft value above its level does no such harm on PAM2, because
every error sign then opposes its decision and the main tap walks down,
while the feedback taps see signs that do not follow the decisions. So the
reset ``FFE_INIT`` of 0.25 sits above what every cable needs (0.10 on the
short cable, 0.23 to 0.27 on the long cable at 400 MBd), and GAIN_GEARS
resets to 0. A gain gear leaves the main tap where the median soft value
sits at its level, and with the long cable's intersymbol interference in
the soft values that is about 0.13, below both the need and the INIT value,
so the gain gears are for software that starts from a main tap it knows to
be low.

While the timing loop runs, the first precursor tap (tap ``FFE_PRE - 1``)
of every pair is held. Without that constraint the FFE re-centres itself on
any phase, the Mueller-Muller average returns to zero wherever the phase has
drifted, and the phase walks away until the precursor span runs out. The
tap cannot be held from the start of EQUALIZE, because INIT leaves it at 0
and the eye of a real line does not open with it there. It cannot be taken
at the first open eye either. A few PAM2 decisions within two levels
of their levels come long before the FFE has converged, and a first
precursor frozen at that point leaves the other taps only a poor constrained
optimum. On the mid cable at 400 MBd the EQUALIZE MSE then stays near 1.2
level squared, against 0.2 with the hold taken at lock.
Nor may the loop take its proportional step while the tap is free, because
the FFE follows the phase. A slave that starts sampling 15 codes or more early then
slides its main tap into the precursor taps, with the loop following.

So, with ``FFE_HOLD.ENABLE`` and ``FFE_HOLD.SOURCE`` set (the reset
values), the loop takes no proportional step in EQUALIZE until the eye has been
open for ``SEC_TIMING_LOCK_WAIT`` decisions in a row after the gain gears
(see `Phase detector`_). Every FFE tap adapts freely until then, at the
start phase or, with a frequency offset, at the phase that the integral term
turns, and the hold takes the tap's own value at the first decision the loop
takes. The phase then moves only as far as the held tap allows. Every eye
counts as closed in the gain gears, so the wait starts only after them and
the hold never takes the zero that INIT leaves in the precursor while only
the main tap adapts. With
``SOURCE`` clear the tap is held from the first cycle of EQUALIZE and with
``ENABLE`` clear it is never held, so there is nothing to wait for, and the
loop moves the phase from the first open eye after the gain gears. Without
the integral term during the wait, a slave at 100 ppm would see its phase
drift about 52 codes over 4,096 symbols, and its eye would not stay open for
the wait.

The loop has settled in cycle t, written settled(t), if in some cycle V
before t the loop took a decision or the open count E (see `Phase
detector`_) read ``SEC_TIMING_LOCK_WAIT``, and run holds in every cycle from
V to t - 1. Lock (see `Lock detector`_) is never high without settled. The
hold is on in cycle t + 1 if, in cycle t, the state is EQUALIZE, EXCHANGE or
TRACK, ``CTRL.MASTER`` is clear,
``FFE_HOLD.ENABLE`` is set, and either ``FFE_HOLD.SOURCE`` is clear or
settled(t) holds. While the hold is on in cycle t + 1:

* with ``SOURCE`` set in t, the tap keeps at the end of t + 1 the live value
  it has in t + 1, guard bits included,
* with ``SOURCE`` clear in t, the tap is set to ``FFE_HOLD.VALUE`` of cycle
  t + 1 with zero guard bits at the end of t + 1,

and no update or exchange changes it. With the reset values (``ENABLE`` and
``SOURCE`` set), a slave whose settled(t) first holds in cycle V keeps the
value the tap has in cycle V + 1, so every FFE update that lands at the end
of V or earlier is in it and none after. V is the cycle after the first
decision the loop takes, or after E first reads ``SEC_TIMING_LOCK_WAIT`` if
that comes first. INIT stops the loop, so every retrain takes the value
afresh. A slave whose eye never stays open long enough in EQUALIZE settles
at its first decision taken in EXCHANGE or TRACK. ``SOURCE`` clear gives the
programmed hold from the first cycle of EQUALIZE, for software that loads a
known set. The reference model and its floating-point
twin apply the same hold.

A held live value pins the relation between the FFE and the phase where the
loop settled, so the loop stays near its start phase. That is fine near the
optimum but not half a symbol away, where a symbol-spaced FFE equalizes
poorly. On the mid cable at 400 MBd a slave that starts 64 codes late moves
only 6 codes and never locks in TRACK. With ``FFE_HOLD.DRIFT`` set, the held
tap walks slowly toward ``FFE_HOLD.RATIO`` times the main tap, and the loop
follows it to the phase where the FFE wants that ratio. The RATIO reset
value of -16/128 is near the MMSE ratio at the best phase of the mid cable
at both rates and of the long cable at 200 MBd, about 8 codes before the
pulse peak on the mid cable at 400 MBd. On the short cable, whose best
ratio is near -0.03, it costs about 3 dB of MMSE margin, so software that
knows its cable can write its own ratio.

DRIFT resets to 0 because the slave's phase moves its transmit clock as
well, and the partner's equalizer must follow. A slave that starts 64 codes
late on the mid cable at 400 MBd settles late in EQUALIZE and then drifts
about 44 codes in the last 11,000 beats of it. It reaches TRACK with no
wrong decision, but the master's FFE, in its finest EQUALIZE gears, cannot
follow such a move, and its MSE ends near 2.5 level squared. Software sets
DRIFT where the partner can retrain or is still equalizing.

The drift moves the tap only while the loop is locked, so a drift that closes
the eye stops itself until the other taps have caught up and lock returns.
While the hold is on with ``SOURCE`` set in cycle t and keeps the tap in t + 1
as above, and ``FFE_HOLD.DRIFT`` and ``timing_lock`` are both set in t, an
FFE update of every tap (not a gain gear update) that lands at the end of
t + 1 moves the tap of pair p by one step::

    K    = the tap's live value in t + 1 (24 bits, guard bits included)
    R    = FFE_HOLD.RATIO of cycle t, signed
    M    = the main tap (tap FFE_PRE) of pair p as it stands in cycle t, 18 bits
    K <- min(K + SEC_HOLD_DRIFT_STEP, 2^23 - 1)   if 2 * K < M * R
    K <- K - SEC_HOLD_DRIFT_STEP                  if 2 * K > M * R

and leaves it as it is if ``2 * K = M * R``. The target ``M * R / 2`` live
LSBs is R/128 times the main tap. The step (32 live LSBs, 2^-16) moves the tap
by 0.1 in about 6,600 updates. For example, a main tap of 0.15 (code 4,915)
with R = -16 gives a target of -39,320 live LSBs, about -0.019, and a held
tap of -0.11 (-230,687) steps up by 32 at every update. No update or
exchange changes the tap otherwise.

Update timing
~~~~~~~~~~~~~

Every canceller chain (echo, NEXT, FEXT) updates one group per error,
group g being the taps with ``k mod 8 = g`` (for FEXT, ``(l - 2) mod 8 =
g``), so each tap updates once in eight errors. An update landing at the end
of cycle W is seen by every use in cycle W + 1 or later.

.. list-table::
   :header-rows: 1

   * - Class
     - Error index
     - Group
     - Decision cycle G
     - Lands at the end of
   * - echo, NEXT
     - sample j
     - ``j mod 8``
     - ``T0(j + 31) + 15``
     - G + 3
   * - FEXT
     - decision n
     - ``n mod 8``
     - ``T0(n + 8) + 12``
     - G + 3
   * - FFE, DFE, training feedback
     - decision m
     - every tap
     - ``T0(m + 8) + 12``
     - G + 1

A tap uses its live coefficient as it stands in the cycle below (taps of the
level tables through the table, which follows its coefficient):

.. list-table::
   :header-rows: 1

   * - Tap
     - Coefficient used for output n as it stands in cycle
   * - echo and NEXT tap k (output is replica ``R(n)``)
     - ``T0(n - k)``
   * - FFE tap k
     - ``T0(n + 8 - k) + 6``
   * - DFE tap 1
     - ``T0(n + 8) + 9``
   * - DFE tap 2
     - ``T0(n + 8) + 8``
   * - DFE taps 3 and 4
     - ``T0(n + 8) + 7``
   * - DFE tap k from 5
     - ``T0(n - k + 8) + 11``
   * - FEXT lag 2
     - ``T0(n + 8) + 8``
   * - FEXT lags 3 and 4
     - ``T0(n + 8) + 7``
   * - FEXT lag l from 5
     - ``T0(n - l + 13) + 6``

Training feedback tap k of the THP build uses its coefficient in the cycle
of DFE tap k. FEXT lag 4 and the chain of the THP build use theirs in the
cycles of `FEXT on the rebuilt partner sequence (THP build)`_, in every
state, because the operand is 32 u outside TRACK but comes at the same
cycle.

With one cycle per beat, for example, an FFE update from decision m lands at
the end of ``T0(m + 21)`` and is used first by tap k for output
``m + 8 + k``. The update pipelines are drained within three cycles of the
first frozen decision cycle, long before a swap's wavefront starts at beat S.

Initialization
~~~~~~~~~~~~~~

INIT, entered in cycle I, writes zero to group g of every live echo, NEXT
and FEXT chain at the end of cycle ``I + 4 + g`` for g from 0 to 7, and at the
end of cycle I + 4 sets every live FFE to ``FFE_INIT.VALUE`` of cycle I + 4
at the main tap (tap ``FFE_PRE``, zero guard bits) and zero elsewhere, clears the live
DFE and, in the THP build, the live precoder and the training feedback
filter. No update is decided in INIT,
and updates decided before it land by I + 2. The guard bits of every
initialized coefficient are zero. The writes are made as scheduled even if
the state leaves INIT before them, and an INIT entered again (a START during
INIT, for example) restarts the schedule from its own I. Of the earlier
schedule, the writes due up to the end of the new I are made and the later
ones are dropped.

A slave's acquisition retry taken in cycle t (see `Acquisition retries`_)
makes the receive half of these writes at the end of t + 1. Every live FFE
is set to ``FFE_INIT.VALUE`` of t + 1 at the main tap and zero elsewhere,
and the live DFE and, in the THP build, the training feedback filter are
cleared, all with zero guard bits. The write wins over everything else that
lands at the end of t + 1. The FFE, DFE and training feedback updates
decided in t are dropped and set no overflow bit, and the first precursor
hold of t + 1 has no effect. Updates decided from t + 1 on land on the
cleared taps as usual. The cancellers, FEXT, the precoder, the monitors and
the step rule's W are left alone, because echo and NEXT do not see the
phase move.

Unfolded decisions (THP build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the THP build the modulo slicer folds its decision into the PAM16 range
for ``m_decision``, but FEXT (tables, chains and regressors) and the timing
detector use the unfolded decision ``u = a + 32 * k``, where k is the modulo
count that brings z into the range -16 to 16. k saturates at -2 and 2, so
``u`` fits 8 bits and a short-lag term is a table product ``X * a`` plus
``X * 32 * k``. FEXT is linear in the line signal, which is the unfolded
sequence, so folded decisions would leave an error of ``32 X`` on every wrap.

Timing recovery
---------------

In slave mode we take the symbol clock from the partner. A Mueller-Muller
phase detector compares each soft value with the decisions next to it, a
proportional and integral loop filter turns the detector output into a phase
step, and a 24-bit phase accumulator drives ``phase_code`` from its top seven
bits. A larger code samples later, by 1/128 symbol per code. The interpolator
moves our whole sampling and transmit clock, so the echo and NEXT cancellers
do not see the phase move. In master mode the partner recovers our clock and
``phase_code`` holds ``PHASE_CFG.MASTER_CODE``.

The loop runs in cycle t, written run(t), when ``CTRL.MASTER`` is clear and
the state is EQUALIZE, EXCHANGE or TRACK in t. The first-precursor hold in `Which
classes run`_ follows the same condition and settled(t). A
freeze of adaptation does not stop the loop.

Phase detector
~~~~~~~~~~~~~~

The detector takes every ``m_decision`` beat in every state. For decision n
of pair p, ``s_p(n)`` is the soft value on ``m_decision`` as an integer
(Q8.8), ``a_p(n) = 2 * index - 15`` is the level of its decision index, and
``w_p(n)`` is the decision on ``dec_level``. In the DFE build w is â, which
equals a. In the THP build the detector uses the unfolded decision u in place
of â::

    d_p(n) = s_p(n) - 256 * a_p(n)                          (17 bits)
    z_p(n) = d_p(n) * w_p(n - 1) - d_p(n - 1) * w_p(n)
    z(n)   = sum of z_p(n) over the pairs set in TIMING_CFG.PAIRS

Decision n - 1 is the one on the previous ``m_decision`` beat. Every step is
exact, and z has 24 bits in the DFE build and 26 bits in the THP build, in
units of 2^-8 level squared. In the DFE build z is the usual
``s(n) * â(n - 1) - s(n - 1) * â(n)``, because the terms
``256 * a(n) * a(n - 1)`` cancel. In the THP build it equals the same form
taken on the unfolded soft value ``s + 256 * (u - a)``, so the fold costs the
detector nothing.

For example, s(n) = 832 (3.25 levels) with a(n) = w(n) = 3 gives d(n) = 64,
and with d(n - 1) = -128 and w(n - 1) = -5 the pair adds
64 * (-5) - (-128) * 3 = 64 to z.

A sample taken late makes z negative on average, and the loop then lowers the
code. With a raised-cosine pulse of 25 % roll-off and random PAM16 on all four
pairs, z averages about -1,280 per code of late sampling near the optimum.

The detector has a limited reach in the THP build. Once the interference
spreads over more than a level, the modulo slicer, which decides on every
odd level out to 79, leaves an error that no longer depends on the phase.
On the mid cable at 400 MBd with the equalizers frozen, z keeps the sign
that brings the phase back from -14 to +11 codes and crosses zero near
-14.6 and +11.6 codes. We measured this with
``python3 -m dv.model.timing_study scurve --cable mid``, whose grid shows
the sign change between +8 and +12 and between -12 and -16 codes, and
with its ``scurve`` function run at single codes for the crossings. A step
within the reach returns by itself. A step beyond it is recovered by a
retrain, because the MSE average then rises past ``LOCK_MSE`` and lock
falls, and the MSE count or the lock count of `Checks and events`_ ends
TRACK with ``IRQ_STATUS.DIVERGE``. With ``CTRL.AUTO_RETRAIN`` set the
start-up then runs again and must reach TRACK within 400,000 symbols of the
step. The DFE build's slicer stops at level 15, and its outer levels keep
the restoring sign out to 40 codes either way, so its steps of 8 and 20
codes return by themselves (``top_track_phase_step``).

In EQUALIZE and EXCHANGE the loop judges decision n only if its eye is open,
which means
that ``|d_p(n)|`` and ``|d_p(n - 1)|`` are both below ``SEC_TIMING_GATE`` (512,
two levels) for every pair set in ``TIMING_CFG.PAIRS``, as read for decision
n. The state is the one of the update cycle U (see below). In EQUALIZE the
eye of decision n is also closed unless the state was EQUALIZE in cycle
``T0(n + 8) + 10`` (U - 6), where the decision was taken on the PAM2
constellation. The few decisions sliced on PAM16 just before EQUALIZE lie
within a level of their decisions whatever the equalizers do, so without
this rule they would start the loop at the first beat of EQUALIZE, on an
FFE that has not begun to adapt. The eye is closed as well while the gear
of cycle U is below ``GEAR_LEN_1.GAIN_GEARS`` of cycle U and the state of U
is EQUALIZE (the gain gears), whatever the soft values, so E and C stay 0
and the loop takes no decision until the gain gears have ended. A decision with a
closed eye moves nothing and is not counted, apart from clearing C and E. With no pair set every eye is
open and z is 0. The example above is open, and a d(n) of 512 on any selected
pair would close it. TRACK judges every decision.

The loop also keeps the open count E, the decisions in a row whose eye was
open. At the end of U, if run(U) holds, decision n sets E to
``min(E + 1, SEC_TIMING_LOCK_WAIT)`` (4096) if its eye is open and to 0 if
it is closed, in every state. In TRACK a closed eye counts as closed only
at the end of a run (see `Lock detector`_). In EQUALIZE, while
``FFE_HOLD.ENABLE`` and ``FFE_HOLD.SOURCE`` are both set in U, a decision with an open eye is taken
only if settled(U) holds (see `Which classes run`_) or E reads 4096 in U.
Until then the decision is judged and acquired but not taken. It updates
S, C and E as a taken one would (see `Lock detector`_), and I, T and P as
`Loop filter and phase accumulator`_ gives for an acquired decision, which
moves the phase by the integral term alone. So a slave whose eye first
opens in beat n takes no proportional step before beat n + 4096, and any
closed eye on the way restarts the wait. EXCHANGE and TRACK take every
decision they judge.

We acquire during the wait because of the frequency offset. While the
phase slides, the free FFE follows it with a lag, so z averages well away
from zero in the direction the loop must turn. At 100 ppm on the mid cable
the open eyes of EQUALIZE average about -1,500 to -6,000 before the loop
moves, against -140 to +40 at 0 ppm. Integrating it brings T to the offset
about 1,000 symbols after the gain gears, the slide stops, and the eye then
opens as it does at 0 ppm and stays open for the wait. A proportional step would instead move the phase that the FFE
is converging on, which is what the wait is there to avoid.

The gain gears keep the loop still because the eye of a short cable can
open on the main tap alone, before the other FFE taps have moved. A wait
counted there would end with the first precursor still at INIT's zero, and
the hold would keep it there.

We need the gate because the FFE enters EQUALIZE at unity on its main tap,
where the soft values are many levels too large or saturated, and the
equalizers take thousands of symbols to reduce the error below a few levels.
Until then z carries a large bias that does not depend on the phase. Taken,
it loads the integrator with a frequency of several codes per symbol, the
FFE follows the moving phase, and the loop never acquires. With the gate the
slave holds its phase until the eye opens and then acquires from there. In
TRACK the PAM16 slicer keeps ``|d|`` within one level except on the outer
levels, so a gate there would only drop outer decisions, and decisions on a
poor line are about as often early as late and carry no bias.

The first beat after ``reset`` has no previous beat, so its z is undefined.
The loop never takes it, because INIT comes first. Its eye is closed in
EQUALIZE all the same if its own ``|d_p(n)|`` reaches the gate on a selected
pair.

Loop filter and phase accumulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop keeps the phase accumulator P (24 bits, unsigned), the integrator I
(32 bits, signed) and the integral term T (24 bits). Decision n reaches the
filter in cycle ``U = T0(n + 8) + SEC_TIMING_UPDATE`` (16). If run(U) holds,
the loop judges the decision, unless the state is EQUALIZE or EXCHANGE and
its eye is closed, and takes it unless the state is EQUALIZE and the loop is
still settling (see `Phase detector`_), in which case it acquires it. At the
end of a U that takes decision n::

    prop = round(z(n) * 2^(9 - KP_SHIFT)) mod 2^24
    P   <- (P + prop + T) mod 2^24
    T   <- round(I * 2^(9 - KI_SHIFT)) mod 2^24
    I   <- sat32(I + z(n))

An acquired decision updates T and I the same way and sets
P <- (P + T) mod 2^24, with no proportional term.

Each right-hand side uses the values held in U, so the T that decision n adds
was formed from the integrator as it stood one taken or acquired decision
earlier. A shift of 9 or less is exact. ``phase_code`` is P[23:17] and shows the step of
decision n from cycle U + 1.

.. list-table:: Control values as the loop reads them
   :header-rows: 1

   * - Value
     - Read in cycle
   * - ``TIMING_CFG.PAIRS``
     - ``T0(n + 8) + SEC_TIMING_PAIRS_READ`` (13) for decision n
   * - ``TIMING_CFG.KP_SHIFT``
     - U - 1
   * - ``TIMING_CFG.KI_SHIFT``, ``FFE_HOLD.ENABLE``, ``FFE_HOLD.SOURCE``,
       ``GEAR_LEN_1.GAIN_GEARS``, the gear
     - U
   * - ``CTRL.MASTER``, ``train_state``, ``PHASE_CFG.MASTER_CODE``,
       ``LOCK_CFG.WINDOW``, ``LOCK_MSE.THRESH``, ``ACQ_TRY.LIMIT``, and
       ``TIMING_CFG.PAIRS`` and ``MSE_p`` for Q
     - every cycle t, for the rules of that cycle

In real units the proportional path moves the phase by 2^-KP_SHIFT code per
level squared of z, and each level squared held in I moves it by
2^-KI_SHIFT code per symbol. With the reset gains and the slope above, the
loop has a natural frequency of about 0.009 rad per symbol and a damping of
about 1.1. A frequency offset is carried by I. For example, 100 ppm is 0.0128
code per symbol, a T of about 1,678, which I reaches near 214,800 with
KI_SHIFT at 16. The code then steps down once every 78 symbols or so.

P wraps at 2^24, which is intended. Like the THP modulo it sets no overflow
bit, and a code of 127 followed by 0 is a step of one code. I saturates at
-2^31 and 2^31 - 1, and an update that saturates raises ``ovf_timing`` in
cycle U + 1, which sets ``IRQ_STATUS.OVF_TIMING``. The largest offset the integrator holds is 2^(23 - KI_SHIFT)
codes per symbol, so a KI_SHIFT of 29 or less holds 100 ppm.

Lock detector
~~~~~~~~~~~~~

Lock is judged on a leaky average of z, on the integral term and on the
error of every selected pair. The loop keeps the average S, with 10 fraction bits (34 bits in the DFE build, 36 bits
in the THP build), and the count C of decisions judged in a row with the
average inside the window. With A = S >>> 10, the average in the units of z,
W the ``LOCK_CFG.WINDOW`` of cycle t and T read as a signed 24-bit number,
the window and the lock follow in every cycle t::

    X                = W if lock(t) = 0, and 2 * W if lock(t) = 1
    lock(t + 1)      = run(t) and C(t) = 4096 and -X < A(t) < X and -F < T(t) < F
                       and Q(t)
    lock_lost(t + 1) = lock(t) and run(t) and not lock(t + 1)

where F is ``SEC_TIMING_LOCK_FREQ`` (8192). Q(t) holds if ``MSE_p`` is below
``LOCK_MSE.THRESH`` in cycle t for every pair set in ``TIMING_CFG.PAIRS`` in
cycle t, and holds with no pair set. ``MSE_p`` is the value the register
reads in cycle t, ``min(M_p >>> 8, 2^24 - 1)`` with M_p as it stands in t
(see `Monitors`_). At the end of U, if run(U)
holds, decision n updates S, C and K, with A, X and K as they stand in U::

    S <- S + z(n) - (S >>> SEC_TIMING_LOCK_LEAK)    if judged    (leak 10)
    C <- min(C + 1, SEC_TIMING_LOCK_WAIT)  if judged, eye open and -X < A < X
    C <- 0                                 otherwise            (wait 4096)
    K <- min(K + 1, SEC_TIMING_CLOSED_RUN - 1)  if the eye is closed
    K <- 0                                 otherwise            (run 3)

K is the run of closed eyes before decision n, cleared like C when the loop
stops. In TRACK the eye of decision n counts as open for C and E while K
reads below ``SEC_TIMING_CLOSED_RUN - 1`` in U, so only the third closed
eye in a row, and every one after it, counts as closed. In EQUALIZE and
EXCHANGE every closed eye counts at once.

In every cycle t with run(t) and not Q(t), C(t + 1) = 0 as well, whether or
not a decision arrives, and this overrides the update above.

A decision that the settling keeps from being taken is judged, so S
and C run through the settling as if the loop were taking it, and
lock can come at the first decision the loop takes. C never exceeds E, so
lock never comes before settled.

The eye of decision n is open as `Phase detector`_ gives, in both states:
``|d_p(n)|`` and ``|d_p(n - 1)|`` are both below ``SEC_TIMING_GATE`` (512)
for every pair set in ``TIMING_CFG.PAIRS`` as read for decision n, and with
no pair set the eye is open. In EQUALIZE a decision with a closed eye is not
judged and moves nothing but C, E and K. In TRACK it is taken as usual and,
once it counts as closed, clears C, so a locked loop whose third closed eye
in a row reaches U shows lock low and ``lock_lost`` in cycle U + 2. Lock
therefore needs the eye open on every selected pair for the whole wait,
apart from runs of one or two closed eyes in TRACK.

``timing_lock`` carries lock and reads as ``STATUS.LOCK``. ``lock_lost`` is a
one-cycle event, and ``IRQ_STATUS.LOCK_LOST`` reads 1 from the cycle after
it. The wait keeps the empty average of a new acquisition from claiming lock,
and the doubled window on the way out keeps detector noise from toggling the
bit. Because C counts only decisions with an open eye, a slave whose
equalizers have not opened the eye does not claim lock. At the
reset window of 256 (one level squared) and the slope above, lock is taken
with an average phase error below 0.2 code and kept below 0.4 code.

The MSE term catches a loop that has lost its line in the THP build. There
the modulo slicer folds every error into one level, so a lost loop keeps
every eye open and its z averages near zero, and without the term such a
loop could keep lock while every decision is wrong. ``LOCK_MSE`` resets to
the reset ``MSE_DIV_THRESH`` in both builds, for the reasons and with the
margins that `Checks and events`_ gives, so a slave whose line holds TRACK
at reset values can lock and one whose line cannot never does. Q needs no
settling of its own, because M_p moves slowly. An error at or above the
threshold restarts the wait like a closed eye, so lock needs Q for the whole
wait. A lost loop whose average hovers near the threshold therefore does not
take lock back in the gaps where it dips below for a moment. Software that
raises ``MSE_DIV_THRESH`` for a long line raises ``LOCK_MSE`` with it.

The frequency and eye terms keep a loop whose phase keeps turning from claiming lock,
because such a loop can hold the average of z near zero. T is the phase step
the loop adds every symbol, and F is 1/16 code per symbol, about 490 ppm, so
a loop that follows 100 ppm (T near 1,678) meets it with room for the
partner's own offset, and one that turns the phase by more never locks. A
loop that slips symbols carries the average through the window edges, and
every excursion restarts the wait. For example, at 2,000 ppm a loop that
follows turns the phase by about 0.26 code per symbol, which T refuses, and
one that slips keeps restarting the wait. A far end that moves faster than the loop can
follow at all (several thousand ppm) spins the error so quickly that the
average can stay inside the window with T small. The eye and MSE terms
refuse that loop. The sampling instant then sweeps across the symbol, and
passes near the symbol edge leave selected pairs two levels or more off
their decisions for a run of closed eyes that restarts the wait. At 2,500
ppm the phase turns by a whole symbol in about 400 symbols, ten times within
one wait. Every such loop also has an MSE of 0.27 level squared or more,
above the reset ``LOCK_MSE``. Such a line never locks and is caught by the
lock count of `Checks and events`_.

The run length keeps the eye term from dropping lock on a healthy but noisy
line. One decision past the gate on a selected pair closes two eyes in a
row, its own and the next, because the eye looks at d(n) and d(n - 1), and
on such a line these decisions come singly. The DFE build's long cable at
200 MBd, for example, puts about a dozen decisions two levels off its
levels in 65,536 beats of TRACK, and with every closed eye counted each of
them restarted the wait. A loop that sweeps the symbol meets runs of three
or more near most symbol edges, but few long ones. In the unit's closed
loop at 2,500 ppm every pass of the sweep holds at least one run of three,
while runs of four miss some passes and runs of five miss about a third of
them, so the run is three.

The eye term alone does not refuse every spinning loop, though. A slave
from a loaded set whose far end turns at 2,500 or 5,000 ppm at 200 MBd can
pass a whole wait without a run of three, and it then holds every pair's
MSE at 0.32 to 0.36 level squared. The MSE term refuses it at the reset
``LOCK_MSE`` of 0.148. Note that software which raises ``LOCK_MSE`` toward
0.27 level squared (see `Checks and events`_) leaves such a loop to the
eye term, and it may then claim lock.

Acquisition retries
~~~~~~~~~~~~~~~~~~~

A slave whose acquisition goes wrong does not wait for the EQUALIZE check.
It clears its receive equalizers and starts again half a symbol away, as
often as EQUALIZE allows. An attempt begins in the first cycle of EQUALIZE
and again in the cycle after each retry. For the attempt the loop keeps two
counts, both 0 in its first cycle:

* A, the decisions that have reached the filter (a beat in U, open or
  closed, taken, acquired or not judged) in cycles of the attempt,
  saturating at 2^20 - 1,
* M, the sum of the proportional steps ``prop`` of the decisions taken in
  the attempt, each read as a signed 24-bit number, saturating at -2^24 and
  2^24.

A decision updates A and M at the end of its U. Both are cleared at the end
of every cycle whose state is not EQUALIZE or in which run is false. The
integral term is left out of M on purpose. At 100 ppm it turns the phase
half a symbol in about 5,000 symbols, long before the loop settles, so a
rule on the whole move would retry every attempt of a slave with a clock
offset.

A retry is wanted in cycle t if run(t) holds, the state of t is EQUALIZE,
and either of these holds in t:

* ``|M| >= 2^23`` (half a symbol),
* ``ACQ_TRY.LIMIT`` is not 0, ``A >= LIMIT`` and settled(t) is false.

The sequencer takes a wanted retry in t unless the state shown in t + 1 is
not EQUALIZE, a restart is due in t or waits for a swap, or
``SWAP_PENDING`` is high in t. A retry that is not taken is wanted again in
the next cycle if its condition still holds.

A retry taken in t replaces every loop update of t. At its end::

    P <- (P - M + 2^23) mod 2^24

with P and M as they stand in t, so the phase lands half a symbol from where
the proportional path would have left it and keeps what the integral term
has turned. I, T, S, C, E, A and M are cleared, settled(t + 1) is false and
lock(t + 1) is 0, without ``lock_lost``. The decision that reaches U in t
moves nothing and its ``ovf_timing`` is dropped. ``phase_code`` shows the
move from t + 1. The gears of EQUALIZE restart from t + 1 (see `Phases and
gears`_), and at the end of t + 1 the receive equalizers are cleared (see
`Initialization`_), so every tap converges again at the new phase with the
first precursor free until the loop settles.

For example, a loop whose proportional steps have taken the phase from code
89 down to code 24 (P at 0x300000, M at -0x820000) retries to P = 0x320000,
code 25, which is half a symbol from code 89.

``ACQ_TRY.RETRIES`` counts the retries taken, saturating at 15. It reads 0
after ``reset`` and from the cycle after every cycle whose state is INIT, and
a retry taken in t shows from t + 1.

The deadline resets to 0, which turns it off and leaves the move rule. A
deadline must let two attempts fit into the reset ``EQUALIZE_LEN`` of
49,152, so it can be at most 24,576, and every good start must settle well
before it. Inside today's EQUALIZE a slave on the mid cable at 400 MBd from
reset values does not settle within 20,480 decisions at 0 ppm
(``top_startup_mid_400`` retried there and then ran away), so no value meets
both. Software that knows its line can set a deadline, and the reset value
is to be taken again once the acquisition has a turn of its own.

Starting, stopping and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the end of every cycle t in which run(t) is false, I, T, S, C, E and K are
cleared, and settled(t + 1) is false. If ``CTRL.MASTER`` is set in t, P is loaded with
``MASTER_CODE * 2^17``, so ``phase_code`` follows ``PHASE_CFG.MASTER_CODE``
one cycle later. Otherwise P keeps its value, except in a cycle t whose
state is INIT or IDLE when the state of t - 1 was EQUALIZE and ``reset``
was low in t - 1, or when the state of t - 1 was TRACK and the lock count of
`Checks and events`_ reached ``LOCK_LIMIT`` in that TRACK while no other
restart waited for a swap (also when the restart that the count starts
waits for one). The first kind of cycle ends an
EQUALIZE that did not pass (a failed check, or a START, HALT or rate change
during EQUALIZE), the second a TRACK that lost its lock for good, whether
the restart that followed came from the lock count or replaced it. At the
end of such a cycle ``P <- (P + 2^23) mod 2^24``, half a symbol (64 codes),
so ``phase_code`` shows the move from t + 1. A slave therefore holds its
phase through IDLE, INIT, CANCEL and QUIET, and each acquisition starts from
the phase the last one left, or half a symbol from it after a failed
EQUALIZE or a TRACK ended by the lock count, with an empty integrator and
lock low.

The move is there for the start phase at which the slave's eye never opens.
The loop takes no decision until the eye opens, so without the move such a
slave would fail its EQUALIZE check and restart at the same phase forever.
Half a symbol away from the worst phase is the best one, and a slave that
fails there as well moves back and keeps alternating, which shows in
``IRQ_STATUS.TRAIN_FAIL``. Any EQUALIZE restart moves the phase, whatever
caused it, because the cause does not matter to the next start, and the
master, whose P follows ``PHASE_CFG.MASTER_CODE``, never moves. The move
after TRACK serves a slave that locked on PAM2 at a phase too poor for
PAM16 (40 to 56 codes late on the mid cable). Its PAM2 eye is open there,
so it passes EQUALIZE and then never locks in TRACK, and without the move
every retrain would bring it back to the same phase. When the
loop stops, lock falls in the next cycle without ``lock_lost``, and a
decision that reaches U after that is not taken.

``reset`` clears P, I, T, S, C, E, K, settled, lock, ``lock_lost`` and ``ovf_timing``, so
``phase_code`` reads 0 in the first cycle after ``reset``. The loop takes no
decision whose ``m_decision`` beat came in or before a cycle with ``reset``
high. The detector history is data and is not reset.

Management port
---------------

Transfers
~~~~~~~~~

The slave follows the Avalon Interface Specifications, section Avalon
Memory-Mapped Interfaces, with the properties listed under `Ports`_.
Commands are taken in order, and every command is answered once, in command
order: a read with exactly ``burstcount`` beats on ``readdatavalid``, a write
(single or burst) with one response on ``writeresponsevalid`` after its last
beat. Bursts are incrementing. Each beat of a burst addresses the word after
the previous one and is decoded on its own. Sustained read bursts return one
beat per cycle after the first.

Commands act in the order they are taken. A write beat taken in cycle c
takes effect in cycle ``max(c + 3, v + 1, p + 1)``, where v is the cycle of
the last beat returned on ``readdatavalid`` for the read commands taken
before c, and p is the cycle in which the write beat taken before it took
effect. Without reads outstanding that is c + 3. In that cycle configuration
outputs change, ``START``, ``HALT`` and ``CAPTURE`` act and shadow words reach
storage. A ``CMD`` beat is judged in cycle e - 3, where e is the cycle it
takes effect (the cycle it is taken unless it waits behind earlier reads),
against the swap, INIT and capture state of that cycle, and a ``SWAP`` acts
from the cycle after as `Coefficient banks and the swap`_ gives. A read taken
after a write returns the written value. Each read beat returns its word as
it stands in one cycle from the take of its burst to the beat's return, with
every write to that word taken before the burst applied and none taken after
it. A word that changes by itself (``MSE_p``, ``STATUS`` or a live
coefficient while adapting, for example) may therefore show any of its values
in that span, and later beats of the same word show them in order. Beat
addresses of a burst wrap from ``0x3FFF`` to ``0x0000``, and a
``burstcount`` of 0 is taken as 1.

``waitrequest`` is high from the cycle after ``reset`` is first sampled
through the first cycle after it falls, as the reset table gives. The slave
raises it while it
can still take two more commands and takes every command presented within
the allowance (section Transfers Using the waitrequestAllowance Property). It
keeps the number of pending reads, a burst counting as one until its last
beat has been returned, at four or below, the allowance commands included.
It keeps pending writes at four or below in the same way, a burst counting
as one from its first beat through its response, so ``waitrequest`` also
rises when the allowance could bring a fifth write. A read or write still
counts as pending in the cycle of its last beat or response.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Access
     - Response
     - Effect
   * - read of a mapped word
     - OKAY
     - its value
   * - read of an unmapped word
     - SLAVEERROR
     - reads zero
   * - write of a read-write or command register
     - OKAY
     - enabled bytes written
   * - write of a read-only register or an unmapped word
     - SLAVEERROR
     - none
   * - write of the live window
     - SLAVEERROR
     - none
   * - write of ``CTRL`` that changes ``RATE`` around a swap
     - SLAVEERROR
     - none, no field of the word changes
   * - write of the shadow window, no swap pending
     - OKAY
     - enabled bytes written
   * - write of either window while a swap is pending
     - SLAVEERROR
     - none
   * - ``CMD`` with ``SWAP`` while a swap or a capture runs or the state
       is INIT (see below), or with ``SWAP_CLASS`` 0
     - SLAVEERROR
     - none
   * - ``CMD`` with ``CAPTURE`` while a swap or a capture runs
     - SLAVEERROR
     - none
   * - ``CMD`` with ``SWAP`` while ``STATUS.PRECODER_ARMED`` is set
     - SLAVEERROR
     - none
   * - ``CMD`` with ``ARM`` in the DFE build, or with a state other than
       EXCHANGE, or while a swap runs or the state is INIT (see below)
     - SLAVEERROR
     - none
   * - write of the shadow precoder window while
       ``STATUS.PRECODER_ARMED`` is set
     - SLAVEERROR
     - none
   * - ``CMD`` with more than one of ``START``, ``HALT``, ``SWAP``,
       ``CAPTURE``, ``ARM``
     - SLAVEERROR
     - none
   * - command accepted under the allowance after ``reset_req`` rose
     - SLAVEERROR
     - none, reads return zero

A ``START``, ``SWAP`` or ``CAPTURE`` answered OKAY counts as running from the
cycle after it is judged, although ``START`` and ``CAPTURE`` act three cycles
later and a ``START`` that meets a swap waits for its end. A later ``CMD``
beat is judged as if that command were already running, so it cannot be
answered OKAY and then dropped. For example, with two ``CAPTURE`` beats
judged in cycles w and w + 1 (or w + 2, w + 3), the first starts a snapshot
and the second answers SLAVEERROR. A ``SWAP`` judged one to three cycles after
an accepted ``START`` or ``CAPTURE`` answers SLAVEERROR the same way, and so
does a ``SWAP`` judged in the cycle a waiting ``START`` acts. A ``CAPTURE``
judged right after an accepted ``SWAP`` meets ``SWAP_PENDING``, which is
already high. ``HALT`` claims nothing. INIT that starts without a command
counts as running from the cycle before it shows, so a ``SWAP`` judged in
the first cycle after ``reset`` with ``CTRL.AUTO_START`` set, in the cycle
in which a restart that waited for a swap fires (to INIT or to IDLE), or in
the cycle in which a failed check, a divergence, the lock count or a rate
change restarts training into INIT at once (``CTRL.AUTO_RETRAIN`` set and no
``HALT`` acting), answers SLAVEERROR. A restart that goes to IDLE at once
starts no INIT, so a ``SWAP`` judged with it is accepted.

A ``CTRL`` write beat that takes effect in cycle e changes ``RATE`` if its
bit 0 differs from ``CTRL.RATE`` as it stands in e - 1 and byte lane 0 is
enabled (or no lane is, see `Byte lanes`_). Such a beat is refused if
``STATUS.SWAP_PENDING`` is high in e - 1 or in e, that is while a swap runs
or when a ``SWAP`` was judged in e - 1, so no symbol of a swap sees the rate
change under it. A refused beat changes no field of ``CTRL`` (the write has
no effect at all) and answers SLAVEERROR. Note that the beat is judged in
e - 1, later than a ``CMD`` beat, so a ``SWAP`` taken right behind a ``CTRL``
write in the same burst or the next command is accepted and refuses the
rate change. A ``CTRL`` write that keeps ``RATE`` is taken as usual during a
swap.

``ARM`` is judged like ``SWAP``, in cycle w = e - 3, against the state of
that cycle, so it answers SLAVEERROR unless the state in w is EXCHANGE, and
also while ``SWAP_PENDING`` is high, one to three cycles after an accepted
``START``, and in the cycles in which a ``SWAP`` would be refused for a
coming INIT. An ``ARM`` while already armed answers OKAY and changes
nothing. A window write beat is refused for the armed swap if
``PRECODER_ARMED`` is set in the cycle it is judged (e - 3 of that beat), so
a write to the shadow precoder window in a later command than the accepted
``ARM`` answers SLAVEERROR, and one in an earlier command is written.

A write burst answers SLAVEERROR if any of its beats does, and its other beats
still take effect. A read burst carries the response of each beat with that
beat. A burst that runs off a window into unmapped words therefore still
returns every beat, with SLAVEERROR on those outside.

Byte lanes
~~~~~~~~~~

A write changes only the bytes whose ``byteenable`` bit is set. A
coefficient occupies bits [17:0] of its word, so lanes 0 to 2 write it and
lane 3 is ignored. A read returns the coefficient sign-extended to 32 bits.
A write with no lane enabled changes nothing and answers as the same write
with its lanes enabled would, so it answers SLAVEERROR on a read-only word. A
command register acts only on the fields in enabled lanes, and a
write-one-to-clear register clears only bits in enabled lanes.

Reset request
~~~~~~~~~~~~~

From the cycle in which ``reset_req`` is high the slave starts no new
command. If a write burst is open (its first beat was taken with ``waitrequest`` low)
it takes its beats, writes them and answers. ``waitrequest`` rises inside it
only while its beats wait behind earlier reads, and otherwise only between
commands. Commands taken under the allowance after that are answered with
SLAVEERROR and have no effect, reads returning zero for every beat. A write
burst begun under the allowance cannot complete, because its later beats are
held off by ``waitrequest``: its beats are discarded and it stays unanswered
until ``reset``. If ``reset_req`` falls first, the slave takes the remaining
beats, discards them and answers SLAVEERROR. Pending reads keep returning
their beats. Adaptation writes stop and a running swap wavefront completes.
A command whose first beat is taken after ``reset_req`` has fallen is taken
and answered as usual, while adaptation stays frozen until ``reset`` (see
`Which classes run`_).

The drain needs one open burst of up to 128 beats taken at one beat a cycle,
four pending read bursts of 128 beats and a wavefront at 200 MBd
(``2 * (SEC_SWAP_DRAIN + SEC_ECHO_TAPS + SEC_SWAP_LEAD + SEC_FFE_PRE) +
SEC_LAT_CYCLES`` cycles), which run side by side. ``reset_req`` must
therefore lead ``reset`` by ``SEC_RESET_REQ_LEAD`` (1,024) cycles. If
``reset`` comes sooner, reads not yet returned and an unfinished write burst
are lost without a response, and a swap cut short leaves each coefficient of
both banks wholly old or wholly new but the banks mixed, so software must
reload them. A coefficient word is written in one cycle and is never
half-written.

Address map
-----------

Word addresses, 14 bits.

.. list-table::
   :header-rows: 1

   * - Range
     - Contents
   * - ``0x0000`` to ``0x00FF``
     - registers, unmapped where the register table lists no word
   * - ``0x1000`` to ``0x1FFF``
     - live coefficient window (read-only)
   * - ``0x2000`` to ``0x2FFF``
     - shadow coefficient window
   * - all other
     - unmapped

Inside each window, at offset:

.. list-table::
   :header-rows: 1

   * - Offset
     - Filter
     - Index
   * - ``0x000`` to ``0x4FF``
     - echo
     - 320 * p + k
   * - ``0x500`` to ``0xAFF``
     - NEXT
     - 128 * (3 * p + s) + k
   * - ``0xB00`` to ``0xBBF``
     - FEXT
     - 16 * (3 * p + s) + (l - 2)
   * - ``0xC00`` to ``0xC7F``
     - FFE
     - 32 * p + k
   * - ``0xC80`` to ``0xCDF``
     - DFE (DFE build only)
     - 24 * p + (k - 1)
   * - ``0xD00`` to ``0xD5F``
     - THP precoder (THP build only)
     - 24 * p + (k - 1)
   * - ``0xD80`` to ``0xDDF``
     - training feedback set, live window only (THP build only)
     - 24 * p + (k - 1)

p is the victim pair, k the tap and l the FEXT lag. The aggressor slot s
numbers the three other pairs in increasing order (victim 1 has aggressors
0, 2, 3 in slots 0, 1, 2). The window of a filter the build lacks is
unmapped. The training feedback set has no shadow bank, so its offsets are
unmapped in the shadow window, and in the live window they are read-only
like every live word. With reduced tap counts each filter keeps its offset and stride
(``SEC_*_TAPS`` at full size) and the words past its tap count are unmapped.

Registers
---------

Reset values are given in hexadecimal. ``BUILD``, ``TAPS`` and ``TAPS2``
read the tap counts of the build, and their reset column gives the full-size
values. Where the reset column gives two values (``a / b``), the DFE build
resets the field to a and the THP build to b. RW fields can be read back, RO fields
ignore writes (the word answers SLAVEERROR if every field in it is RO), W1C
bits clear where a one is written, WC counters clear on any write with a lane
enabled, and CMD fields act once and read zero. Unlisted bits read zero and
ignore writes. In the DFE build ``EXCHANGE_LEN``, ``LINK`` and the
``OVF_THP`` and ``SET_READY`` enables of ``IRQ_ENABLE`` read and write as
listed and act on nothing.

.. list-table::
   :header-rows: 1

   * - Addr
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - 31:0
     - ID
     - RO
     - 53454301
     - block identifier
   * - 0x001
     - BUILD
     - 0
     - THP
     - RO
     - build
     - 1 in the THP build
   * -
     -
     - 31:16
     - ECHO_TAPS
     - RO
     - 140
     - echo taps per pair
   * - 0x002
     - TAPS
     - 15:0
     - NEXT_TAPS
     - RO
     - 80
     - NEXT taps per path
   * -
     -
     - 23:16
     - FFE_TAPS
     - RO
     - 20
     - FFE taps
   * -
     -
     - 31:24
     - FB_TAPS
     - RO
     - 18
     - DFE or precoder taps
   * - 0x003
     - TAPS2
     - 7:0
     - FEXT_TAPS
     - RO
     - 10
     - FEXT taps per path
   * -
     -
     - 15:8
     - FFE_PRE
     - RO
     - 08
     - FFE precursor taps
   * - 0x004
     - CTRL
     - 0
     - RATE
     - RW
     - 0
     - 0 for 400 MBd, 1 for 200 MBd
   * -
     -
     - 1
     - MASTER
     - RW
     - 0
     - 1 for master (phase from register), 0 for slave
   * -
     -
     - 2
     - AUTO_START
     - RW
     - 1
     - start training when ``reset`` ends
   * -
     -
     - 3
     - AUTO_RETRAIN
     - RW
     - 1
     - restart at INIT after a failed check or divergence
   * -
     -
     - 4
     - FREEZE
     - RW
     - 0
     - hold every live coefficient
   * -
     -
     - 5
     - QUIET
     - RW
     - 0
     - transmit level 0 on every pair
   * -
     -
     - 6
     - FILTERED_ERROR
     - RW
     - 1
     - echo and NEXT tracking use the slicer error filtered by the FFE
   * - 0x005
     - CMD
     - 0
     - START
     - CMD
     - 0
     - start training at INIT
   * -
     -
     - 1
     - HALT
     - CMD
     - 0
     - stop training, sequencer to IDLE
   * -
     -
     - 2
     - SWAP
     - CMD
     - 0
     - request a swap of class SWAP_CLASS
   * -
     -
     - 5:4
     - SWAP_CLASS
     - CMD
     - 0
     - 1 receive, 2 precoder, 3 both
   * -
     -
     - 6
     - CAPTURE
     - CMD
     - 0
     - start an echo snapshot as ``CAPTURE_CFG`` says
   * -
     -
     - 7
     - ARM
     - CMD
     - 0
     - arm a precoder swap for the first beat of TRACK (THP build, EXCHANGE)
   * - 0x006
     - STATUS
     - 0
     - SWAP_PENDING
     - RO
     - 0
     - a swap is running
   * -
     -
     - 1
     - INIT_BUSY
     - RO
     - 0
     - the state is INIT (the INIT writes can outlast it)
   * -
     -
     - 2
     - CAPTURE_BUSY
     - RO
     - 0
     - a snapshot is being captured or sent
   * -
     -
     - 3
     - LOCK
     - RO
     - 0
     - timing loop locked
   * -
     -
     - 4
     - FROZEN
     - RO
     - 0
     - adaptation is frozen now, for any reason
   * -
     -
     - 5
     - SET_READY
     - RO
     - 0
     - the training feedback set is frozen and readable (THP build)
   * -
     -
     - 6
     - PRECODER_ARMED
     - RO
     - 0
     - a precoder swap is armed for the first beat of TRACK (THP build)
   * -
     -
     - 10:8
     - TRAIN_STATE
     - RO
     - 0
     - as ``train_state``
   * - 0x008
     - IRQ_STATUS
     - 0
     - SWAP_DONE
     - W1C
     - 0
     - a swap ended
   * -
     -
     - 1
     - CADENCE_ERR
     - W1C
     - 0
     - a beat off the cadence
   * -
     -
     - 5:2
     - CLIP
     - W1C
     - 0
     - a clipped sample on pair 0 to 3
   * -
     -
     - 6
     - OVF_INGRESS
     - W1C
     - 0
     - trim saturated
   * -
     -
     - 7
     - OVF_CANCEL
     - W1C
     - 0
     - echo or NEXT coefficient update saturated
   * -
     -
     - 8
     - OVF_FEXT
     - W1C
     - 0
     - FEXT coefficient update saturated
   * -
     -
     - 9
     - OVF_FFE
     - W1C
     - 0
     - residual, FFE output or FFE update saturated (not by decisions below ``SEC_FLUSH`` after ``reset``)
   * -
     -
     - 10
     - OVF_SLICER
     - W1C
     - 0
     - soft value, error or DFE update saturated (not by decisions below ``SEC_FLUSH`` after ``reset``)
   * -
     -
     - 11
     - OVF_THP
     - W1C
     - 0
     - training feedback update saturated (THP build)
   * -
     -
     - 12
     - TRAIN_FAIL
     - W1C
     - 0
     - a start-up check failed
   * -
     -
     - 13
     - DIVERGE
     - W1C
     - 0
     - MSE above the divergence threshold too long, or a slave without
       lock in TRACK for ``LOCK_LIMIT`` symbols
   * -
     -
     - 14
     - TRAIN_DONE
     - W1C
     - 0
     - the sequencer reached TRACK
   * -
     -
     - 15
     - LOCK_LOST
     - W1C
     - 0
     - the timing loop left lock
   * -
     -
     - 16
     - CAPTURE_DONE
     - W1C
     - 0
     - a snapshot packet was sent
   * -
     -
     - 17
     - OVF_TIMING
     - W1C
     - 0
     - timing loop integrator saturated
   * -
     -
     - 18
     - SET_READY
     - W1C
     - 0
     - the training feedback set was frozen at the end of EQUALIZE (THP
       build)
   * - 0x009
     - IRQ_ENABLE
     - 18:0
     - ENABLE
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x010 + p
     - TRIM_p
     - 9:0
     - OFFSET
     - RW
     - 0
     - DC offset o_p, ADC LSB
   * -
     -
     - 27:16
     - GAIN
     - RW
     - 400
     - gain g_p, Q2.10
   * - 0x014 + p
     - DELAY_p
     - 4:0
     - BULK
     - RW
     - 0
     - bulk delay d_p, symbols
   * -
     -
     - 13:8
     - ALIGN
     - RW
     - 0
     - alignment depth A_p, symbols
   * - 0x018
     - CLIP_CFG
     - 8:0
     - LEVEL
     - RW
     - 1FF
     - clip level L
   * -
     -
     - 31:16
     - HOLDOFF
     - RW
     - 100
     - symbols adaptation stays frozen after a clip
   * - 0x020 + p
     - CLIP_COUNT_p
     - 15:0
     - COUNT
     - WC
     - 0
     - clipped samples on pair p, saturating at FFFF
   * - 0x024 + p
     - SNR_p
     - 15:0
     - SNR
     - RO
     - 0
     - slicer SNR of pair p in dB, unsigned Q8.8, FFFF while ``MSE_p`` is 0
       (see `Monitors`_)
   * - 0x028 + p
     - MSE_p
     - 23:0
     - MSE
     - RO
     - 0
     - MSE monitor of pair p, Q8.16 in level units squared
   * - 0x040
     - CANCEL_LEN
     - 19:0
     - LEN
     - RW
     - 18000
     - symbols in each of CANCEL and QUIET
   * - 0x041
     - EQUALIZE_LEN
     - 19:0
     - LEN
     - RW
     - 0C000
     - symbols in EQUALIZE
   * - 0x042
     - GEAR_LEN_0
     - 19:0
     - LEN
     - RW
     - 00800
     - beats of gear 0 in CANCEL, each later gear twice the one before
   * - 0x043
     - CANCEL_CHECK
     - 4:0
     - SHIFT
     - RW
     - 07
     - CANCEL passes if residual power times 2^SHIFT is below raw power
   * - 0x044
     - MSE_EQ_THRESH
     - 23:0
     - THRESH
     - RW
     - 00C000
     - EQUALIZE passes if MSE is below this (Q8.16)
   * - 0x045
     - MSE_DIV_THRESH
     - 23:0
     - THRESH
     - RW
     - 002600
     - divergence threshold (Q8.16)
   * - 0x046
     - DIV_COUNT
     - 19:0
     - COUNT
     - RW
     - 01000
     - symbols above the threshold that count as divergence
   * - 0x047
     - MSE_CFG
     - 3:0
     - LEAK
     - RW
     - A
     - leak shift of the MSE average
   * - 0x048
     - FFE_HOLD
     - 17:0
     - VALUE
     - RW
     - 0
     - first precursor tap held while the timing loop runs, with SOURCE 0
   * -
     -
     - 25:18
     - RATIO
     - RW
     - F0
     - target of the drift as a multiple of the main tap, signed, in units
       of 1/128
   * -
     -
     - 29
     - DRIFT
     - RW
     - 0
     - 1 to walk a held live value toward RATIO times the main tap while
       the loop is locked
   * -
     -
     - 30
     - SOURCE
     - RW
     - 1
     - 1 to keep the tap's live value from the cycle the loop settles
       (with ENABLE set, EQUALIZE then keeps the phase until it settles), 0
       to hold VALUE
   * -
     -
     - 31
     - ENABLE
     - RW
     - 1
     - hold the first precursor tap
   * - 0x049
     - FFE_INIT
     - 17:0
     - VALUE
     - RW
     - 02000
     - main FFE tap written by INIT (Q3.15)
   * - 0x04A
     - FILT_CFG
     - 3:0
     - SHIFT
     - RW
     - 7
     - FFE coefficient shift of the filtered canceller error
   * - 0x04B
     - GEAR_LEN_1
     - 19:0
     - LEN
     - RW
     - 00400
     - beats of gear 0 in EQUALIZE
   * -
     -
     - 26:24
     - GAIN_GEARS
     - RW
     - 0
     - EQUALIZE gears below this are gain gears, in which only the FFE main
       tap adapts
   * - 0x04C
     - GEAR_LEN_2
     - 19:0
     - LEN
     - RW
     - 02000
     - beats of gear 0 in TRACK
   * - 0x04D
     - EXCHANGE_LEN
     - 19:0
     - LEN
     - RW
     - 02000
     - symbols in EXCHANGE (THP build)
   * - 0x04E
     - LINK
     - 0
     - PARTNER_ARMED
     - RW
     - 0
     - software has seen the partner's precoder swap armed, cleared by INIT
   * - 0x050
     - TIMING_CFG
     - 3:0
     - PAIRS
     - RW
     - F
     - pairs feeding the phase detector
   * -
     -
     - 12:8
     - KP_SHIFT
     - RW
     - 08
     - proportional gain 2^-KP_SHIFT
   * -
     -
     - 20:16
     - KI_SHIFT
     - RW
     - 10
     - integral gain 2^-KI_SHIFT
   * - 0x051
     - PHASE_CFG
     - 6:0
     - MASTER_CODE
     - RW
     - 0
     - ``phase_code`` in master mode
   * - 0x052
     - LOCK_CFG
     - 15:0
     - WINDOW
     - RW
     - 0100
     - lock window of the detector average
   * - 0x053
     - PHASE
     - 6:0
     - CODE
     - RO
     - 0
     - current ``phase_code``
   * - 0x054
     - LOCK_LIMIT
     - 19:0
     - LEN
     - RW
     - 08000
     - symbols a slave may spend in TRACK without lock, 0 for no limit
   * - 0x055
     - LOCK_MSE
     - 23:0
     - THRESH
     - RW
     - 002600
     - lock needs ``MSE_p`` below this on every selected pair for the whole wait (Q8.16)
   * - 0x056
     - ACQ_TRY
     - 19:0
     - LIMIT
     - RW
     - 0
     - decisions an acquisition attempt of a slave may take without settling,
       0 for no limit
   * -
     -
     - 27:24
     - RETRIES
     - RO
     - 0
     - acquisition retries since INIT, saturating at 15
   * - 0x058
     - CAPTURE_CFG
     - 8:0
     - FIRST
     - RW
     - 0
     - first echo tap of a snapshot
   * -
     -
     - 24:16
     - COUNT
     - RW
     - 140
     - taps in a snapshot, 1 to ``SEC_ECHO_TAPS``
   * -
     -
     - 29:28
     - PAIR
     - RW
     - 0
     - pair of a snapshot
   * - 0x060 + 2(3c + h)
     - STEP_c_h_0
     - 4:0, 12:8, 20:16, 28:24
     - GEAR0 to GEAR3
     - RW
     - see below
     - step-size shifts of filter class c in phase h, gears 0 to 3
   * - 0x061 + 2(3c + h)
     - STEP_c_h_1
     - 4:0, 12:8, 20:16, 28:24
     - GEAR4 to GEAR7
     - RW
     - see below
     - the same for gears 4 to 7
   * - 0x080
     - STEP_RULE
     - 0
     - ENABLE
     - RW
     - 1
     - echo and NEXT steps follow `Canceller steps`_
   * - 0x081
     - STEP_OFFSET
     - 9:0
     - ECHO
     - RW
     - 00E
     - signed offset of the echo rule shift, quarter bits
   * -
     -
     - 25:16
     - NEXT
     - RW
     - 00E
     - signed offset of the NEXT rule shift, quarter bits
   * - 0x082
     - W_CAP
     - 31:0
     - CAP
     - RW
     - 300000
     - cap of every ``W_p``, in units of 2^-4

Step-size classes c are echo 0, NEXT 1, FEXT 2, FFE 3, DFE 4; phases h are
CANCEL 0, EQUALIZE 1, TRACK 2. A step of shift s changes a coefficient by
2^-s times its regressor, and shift 31 stops the class. The reset values are
the step table of `Steps`_. With ``STEP_RULE.ENABLE`` set the echo and NEXT
entries cap the rule shift of `Canceller steps`_.

Interrupt
---------

``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, registered, so it follows a
status or enable change by one cycle. It stays high until software clears
every enabled cause through ``s_mm``. A cause that fires again in the cycle
it is cleared stays set.

The clip, cadence and overflow bits read 1 from the cycles below, where j is
an aligned index, n a decision index and W the cycle at whose end a
saturated coefficient update lands (see `Update timing`_). ``OVF_TIMING`` is
given in `Loop filter and phase accumulator`_.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
     - Reads 1 from
   * - ``CADENCE_ERR``
     - cycle c off the cadence
     - c + 2
   * - ``CLIP_p``
     - clip of pair p at aligned index j
     - ``T0(j) + 5``
   * - ``OVF_INGRESS``
     - trim of aligned index j saturated
     - ``T0(j) + 5``
   * - ``OVF_FFE``
     - residual j saturated
     - ``T0(j) + 7``
   * -
     - ``y_p(n)`` saturated
     - ``T0(n + SEC_FFE_PRE) + 10``
   * -
     - FFE update saturated
     - W + 3
   * - ``OVF_SLICER``
     - soft value or error of decision n saturated
     - ``T0(n + SEC_FFE_PRE) + 13``
   * -
     - DFE update saturated
     - W + 2
   * - ``OVF_CANCEL``, ``OVF_FEXT``
     - echo, NEXT or FEXT group update saturated
     - W + 2
   * - ``OVF_THP``
     - training feedback update saturated
     - W + 3

Residuals, FFE outputs and decisions whose index is below ``SEC_FLUSH``
after ``reset`` come from unreset chain registers (see `Latency`_), so their
saturation sets no bit. A residual that saturates at index
``SEC_FLUSH - 1`` after power-up therefore leaves ``OVF_FFE`` at 0, and one
at ``SEC_FLUSH`` sets it from ``T0(SEC_FLUSH) + 7``. An update that lands
at the end of cycle r (see `Unit boundaries`_) sets no bit, because its
enable may be a power-up value. Every other event in the table sets its bit
from the first beat after ``reset``.

Diagnostics packets
-------------------

A snapshot copies ``COUNT`` live echo coefficients of pair ``PAIR`` from tap
``FIRST`` on (``CAPTURE_CFG`` as it stands when ``CMD.CAPTURE`` acts) into
the snapshot buffer and sends them as one packet. A first tap plus count past
the last tap wraps to tap 0. A COUNT of 0 counts as 1, a COUNT above
``SEC_ECHO_TAPS`` as ``SEC_ECHO_TAPS``, and a FIRST at or past
``SEC_ECHO_TAPS`` as 0.

The capture rides on the adapter's group reads, which it presents for every
sample j (in cycle ``G + 1``, G the decision cycle ``T0(j + 31) + 15``)
whether or not the update is made. With ``CMD.CAPTURE`` acting in cycle e,
let j0 be the first sample with ``j0 mod 8 = FIRST mod 8`` whose group read
is presented in cycle e + 4 or later. The reads are presented from the
first beat after ``reset`` on, for samples from j = -31, so a capture that
acts within the first beats after ``reset`` has a negative j0. The read for
sample ``j0 + c`` supplies
tap ``FIRST + c`` (wrapped) for c from 0 to ``COUNT - 1``, and the echo
updates of the captured pair decided from e + 1 up to and including the
decision cycle of sample ``j0 + COUNT - 1`` are dropped, so the snapshot is
one consistent set. Other pairs and filters adapt as usual.

The packet follows the capture. The header beat carries symbol 0 =
``PAIR << 28 | COUNT << 16 | FIRST`` with COUNT and FIRST as the capture used
them, symbol 1 = j0 (low 32 bits, two's complement), symbols 2 and 3 zero. Each following beat carries four coefficients (the 18-bit live
values) sign-extended to 32 bits, tap order from symbol 0. A packet has
``1 + ceil(COUNT / 4)`` beats and the last has ``m_diag_empty`` =
``(4 - COUNT mod 4) mod 4``, the unused symbols reading zero.
``STATUS.CAPTURE_BUSY`` is high from e + 1 through the cycle L in which the
last beat is transferred, and ``IRQ_STATUS.CAPTURE_DONE`` reads 1 from
L + 2. A capture needs the sample stream, so without beats it stays busy
until ``reset``. The source follows readyLatency 1 and readyAllowance 2 (Avalon
Interface Specifications, section Data Transfers Using readyLatency and
readyAllowance) and never drops, repeats or reorders a beat.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - two MM commands
     - taken and answered in command order
   * - MM write to the shadow window and a swap request in one write burst
     - beats before the ``CMD`` beat are written; the swap starts from the
       ``CMD`` beat, so later window beats answer SLAVEERROR
   * - swap request while a swap, INIT or capture runs
     - SLAVEERROR, nothing changes
   * - capture request while a swap or capture runs
     - SLAVEERROR, nothing changes
   * - swap request judged after an accepted ``START`` or ``CAPTURE``,
       or capture request after an accepted ``CAPTURE``, that has not acted
       yet
     - SLAVEERROR, nothing changes, as if the earlier command were running
       (see `Responses`_)
   * - capture and INIT
     - both run, and a snapshot taken while INIT writes its zeros holds
       old or zero values tap by tap, order free
   * - retrain (``START``, failed check, divergence) during a swap
     - answered OKAY, INIT shows from the cycle after ``SWAP_PENDING`` falls,
       and a ``HALT`` before then cancels it
   * - ``CTRL`` write that changes ``RATE``, taking effect in cycle e, with
       ``SWAP_PENDING`` high in e - 1 or e
     - SLAVEERROR, no field of ``CTRL`` changes (see `Responses`_)
   * - MM write to a window taken after w and before ``SWAP_PENDING`` falls
     - SLAVEERROR, even if its burst completes after the swap
   * - adaptation update and a swap
     - every update decided from w + 1 until the swap ends is dropped, so
       no update lands after beat S starts the wavefront
   * - MM read of a window during a swap
     - each word returns its old or new value, order free
   * - clip during a swap
     - counted and flagged, the swap is unaffected, adaptation stays frozen
       until the later of the swap end and the hold-off end
   * - ``reset_req`` during a swap
     - the wavefront completes within the lead
   * - ``reset_req`` during an open write burst
     - the burst completes and is answered
   * - ``reset_req`` and a new command in the same cycle
     - the command is taken under the allowance and answered SLAVEERROR
   * - ``CTRL.RATE`` write taken in cycle w and not refused
     - takes effect at once, for the beats already in the pipeline too, and
       training, if running, restarts at INIT. If a beat has T0 from
       w - 1 - ``SEC_LAT_CYCLES`` to w + 4, decisions from
       i - ``SEC_FFE_PRE`` - ``SEC_LAT_CYCLES`` - 1 to k + ``SEC_FLUSH`` are
       undefined, where i is the first beat with ``T0(i) >= w - 1`` and k the
       last beat with ``T0(k) <= w + 4``. Beats that keep the old cadence
       after the write are off the new cadence, with the effects given in
       `Clock, reset and cadence`_
   * - ``DELAY_p`` written in cycle w
     - decisions from i - 94 - ``SEC_FFE_PRE`` - ``SEC_LAT_CYCLES`` to
       i + ``SEC_FLUSH`` are undefined, where i is the first beat with
       ``T0(i) >= w - 1``, because the chains still hold products of the old
       alignment
   * - other register write taken in cycle w
     - reaches every beat with ``T0 >= w + 5`` and no beat with
       ``T0 < w - 1``, and a beat in between may see the old or the new
       value field by field. After a ``TRIM_p`` write the decisions whose
       FFE span holds such a beat are undefined. After a ``CTRL.QUIET`` write
       such a beat carries its level or 0, and the history follows
       ``m_txdac``. A write to ``IRQ_STATUS`` or ``IRQ_ENABLE`` changes
       ``irq`` two to four cycles later
   * - W1C write and a new event on one bit in one cycle
     - the bit stays set
   * - ``LINK`` write taking effect in a cycle whose state is INIT
     - ``PARTNER_ARMED`` is cleared, the write is lost
   * - retrain, rate change or ``HALT`` while a precoder swap is armed
     - the armed swap is cancelled in the first cycle of INIT or IDLE and
       never starts
   * - ``START``, ``HALT`` or rate change acting in ``T0(L)`` of an
       EXCHANGE that passes
     - INIT (IDLE) shows from ``T0(L) + 1`` in place of TRACK, so the armed
       swap never starts and the arm is cancelled there
   * - ``ARM`` and the last beat of EXCHANGE
     - an ``ARM`` judged in cycle ``T0(L)`` or later is too late and the
       exchange fails. One judged in ``T0(L)`` answers SLAVEERROR when the
       failure restarts training into INIT, because that INIT counts as
       running from ``T0(L)``, and sets no arm
   * - shadow precoder write judged before ``ARM`` and the armed swap
     - the swap takes the write at both rates, also when it takes effect in
       ``T0(L) + 1``
   * - capture and the armed precoder swap
     - a ``CAPTURE`` judged in ``T0(L)`` or earlier runs even if it acts
       once the swap has started, and a capture that runs when the swap
       starts runs on beside it, because the swap exchanges only the
       precoder banks and the snapshot reads echo words
   * - WC write and a clip in one cycle
     - the counter becomes 0 and the clip is lost

Unit boundaries
---------------

The units sit in ``sec_top`` and talk over the signals below. The echo and
NEXT replicas are two instances of one module, sec_replica, which differ only
in their chain count (4 pairs or 12 paths), tap count and coefficient window.
Every value is registered at the unit boundary and carries the valid of its
beat. A cycle is given relative to ``T0(j)``, the cycle of beat j. At 200 MBd
the same cycle offsets hold, and a unit that needs the beat before or after
uses the regular cadence to find it, so every internal alignment assumes the
cadence is regular.

.. list-table::
   :header-rows: 1

   * - Signal group
     - From
     - To
     - Cycle
     - Content
   * - ``ing_valid``, ``ing_sample``, ``ing_clip``
     - sec_ingress
     - sec_ffe, sec_adapt, sec_train, sec_csr
     - T0(j) + 4
     - ``t_p(j)`` (4 x 14 bits) and clip flags of aligned index j
   * - ``txh_valid``, ``txh_echo_sym``, ``txh_next_sym``
     - sec_txhist
     - sec_replica (``u_echo``, ``u_next``)
     - T0(j) - 2
     - the symbol ``a_q(j - 8 - A_p)`` each chain absorbs for output j
       (echo: q = p; NEXT path 3p+s: q = aggressor s of p)
   * - ``echo_replica``, ``next_replica``
     - sec_replica (``u_echo``, ``u_next``)
     - sec_ffe
     - T0(j) + 2
     - chain outputs for index j (4 x 31 bits, 12 x 29 bits)
   * - ``ffe_valid``, ``ffe_out``
     - sec_ffe
     - sec_slicer
     - T0(n + 8) + 8
     - ``y_p(n)``, 4 x 24 bits
   * - ``fext_tail``
     - sec_fext
     - sec_slicer
     - T0(n + 8) + 8
     - lags 5 to 17 of ``fext_p(n)``, 4 x 28 bits
   * - ``fext_table``
     - sec_fext
     - sec_slicer
     - static per bank
     - level tables of lags 2 to 4, 12 paths x 3 lags x 8 odd multiples
   * - ``dec_valid``, ``dec_level``
     - sec_slicer
     - sec_fext, sec_adapt, sec_timing
     - T0(n + 8) + 11
     - ``â_p(n)``, 4 x 5 bits
   * - ``m_decision``, ``slc_error``
     - sec_slicer
     - port, sec_adapt, sec_train
     - T0(n + 8) + 12
     - decision, soft value, error
   * - ``coef_wr_*``
     - sec_csr
     - filter units
     - one cycle
     - shadow write: window offset (12 bits), data (18 bits), lane mask (3)
   * - ``coef_rd_*``
     - sec_csr, filter units
     - filter units, sec_csr
     - ``SEC_COEF_RD_LAT`` (3) cycles
     - bank, window offset; each unit returns its word or zero
   * - ``swap_mark``, ``swap_class``
     - sec_csr
     - filter units, sec_txhist
     - T0(S) + 1
     - one-cycle pulse marking beat S, class held while pending
   * - ``*_ovf``
     - each unit
     - sec_csr
     - any
     - one-cycle overflow events, made sticky in ``IRQ_STATUS``
   * - ``cadence_err``, clip events
     - sec_ingress
     - sec_csr
     - any
     - one-cycle events

On ``coef_rd_*`` the bank bit is 0 for the live window and 1 for the shadow
window. A read presented on ``coef_rd_*`` in cycle c returns the word as it
stands at the end of cycle c, so a live word includes an update or hold
enabled in cycle c and none enabled later. A shadow write presented in
cycle t lands at the end of cycle t in sec_ffe, sec_fext and sec_txhist and
at the end of cycle t + 1 in the cancellers and sec_slicer, so it is seen by
every read presented in cycle t + 1 or later. sec_txhist exchanges its
precoder banks at the end of the ``swap_mark`` cycle, so a precoder write
presented in an earlier cycle is taken by the swap. sec_csr never presents a read and a write
of the same word in one cycle. Every filter unit finds the wavefront by
counting its own beats from ``swap_mark`` and takes the rate from
``CTRL.RATE`` in the cycle of ``swap_mark``. sec_slicer reads the lag 3 and 4
entries of ``fext_table`` for decision n in cycle ``T0(n + 8) + 8`` and the
lag 2 entries in cycle ``T0(n + 8) + 9``. In the THP build it reads lag 3 in
``T0(n + 8) + 8`` and lag 2, ``fext_tail`` and ``fext_lag4`` in
``T0(n + 8) + 9``. ``init_busy`` is high from the cycle
after ``cmd_start`` until INIT ends, and ``capture_busy`` from the cycle after
``cmd_capture`` until the packet has been sent.

Each canceller chain has a group port on its live bank for adaptation and
initialization. Group g is the taps k with ``k mod 8 = g``. A group read
returns the 24-bit live values of group g one cycle after the index is
presented, and a group write lands at the end of the cycle it is presented.
From the cycle after ``swap_mark`` until tap 0 has exchanged, group writes to
a chain are ignored, and the adapter presents none.

sec_txhist serves the regressors. ``rgr_group`` g and ``rgr_lag`` L presented
in cycle c return in cycle c + 1, as entry i of echo chain p, the symbol
``a_p(J - L - 8i - g - 8 - A_p)``, and the aggressor's symbol at the same
index for NEXT path 3p+s. J is the index of the chain input on ``txh_*`` in
cycle c, or of the last one presented if ``txh_valid`` is low.

A DFE or FFE update enabled in cycle ``T0(m + 8) + 13`` changes the live
coefficient at the end of that cycle. DFE tap k from 5 on forms its product
for decision n in cycle ``T0(n - k + 8) + 11`` from the coefficient held in
that cycle. The level table of DFE taps 1 to 4 follows its coefficient one
cycle later and is read for decision n in cycle ``T0(n + 8) + 10`` (tap 1),
``+ 9`` (tap 2) and ``+ 8`` (taps 3 and 4).

The FFE and DFE taps update in place, ``c <= sat(c + step)``, one tap per
product, every symbol the adapter enables them.
Adaptation, training and diagnostics talk over these signals:

.. list-table::
   :header-rows: 1

   * - Signal group
     - From
     - To
     - Cycle
     - Content
   * - ``res_valid``, ``res_data``
     - sec_ffe
     - sec_adapt, sec_train
     - T0(j) + 5
     - ``r_p(j)``, 4 x 16 bits
   * - ``ffe_live_q``
     - sec_ffe
     - sec_adapt
     - t + 1
     - ``Fq`` of every live FFE coefficient, from F as it stands in cycle t
       and ``FILT_CFG.SHIFT`` as it stands in t - 1, 4 x 32 x 8 bits, tap k
       of pair p at
       ``[8 * (32 * p + k) +: 8]``
   * - ``ffe_main_tap``
     - sec_ffe
     - sec_adapt
     - as held
     - upper 18 bits of the live ``F_p[FFE_PRE]`` of cycle t, 4 x 18 bits
   * - ``res_power``, ``error_power``
     - sec_train
     - sec_adapt
     - as held
     - ``Ares_p`` and ``M_p`` of cycle t, 4 x 39 bits each
   * - ``res_armed``, ``error_armed``
     - sec_train
     - sec_adapt
     - as held
     - ``N_A`` and ``N_M`` of cycle t at least ``2^MSE_CFG.LEAK`` of cycle t
   * - ``train_state``, ``train_gear``
     - sec_train
     - sec_adapt, sec_top
     - as held
     - ``state(t)`` and the gear of cycle t
   * - ``init_busy``
     - sec_train
     - sec_csr
     - as held
     - state is INIT
   * - ``init_due``
     - sec_train
     - sec_csr
     - same cycle
     - INIT shows in the next cycle without a command, from the phase
       checks of this cycle, so the path crosses both units in one cycle
   * - ``init_start``
     - sec_train
     - sec_adapt
     - I
     - one-cycle pulse in the first cycle of every INIT entry
   * - ``train_fail``, ``diverge``, ``train_done``
     - sec_train
     - sec_csr
     - first cycle of the following state
     - one-cycle events
   * - ``snr``, ``mse``
     - sec_train
     - sec_csr
     - as held
     - ``SNR_p`` (4 x 16 bits), ``MSE_p`` (4 x 24 bits)
   * - ``rgr_group``, ``rgr_lag``
     - sec_adapt
     - sec_txhist
     - G + 1
     - group and lag of the regressor read for sample j
   * - ``*_grp_index``
     - sec_adapt
     - sec_replica (``u_echo``, ``u_next``), sec_fext
     - G + 1
     - group read, every sample or decision
   * - ``*_grp_wr_en``, ``*_grp_wr_index``, ``*_grp_wr_data``
     - sec_adapt
     - sec_replica (``u_echo``, ``u_next``), sec_fext
     - G + 3, or INIT
     - group write, one enable per chain
   * - ``ffe_upd_en``, ``ffe_upd_negative``, ``dfe_upd_en``,
       ``dfe_upd_negative``, ``dfe_upd_shift``
     - sec_adapt
     - sec_ffe, sec_slicer
     - G + 1 = ``T0(m + 8) + 13``
     - in-place update enable per pair, ``negative`` set to subtract Δ
   * - ``ffe_upd_main``
     - sec_adapt
     - sec_ffe
     - G + 1 = ``T0(m + 8) + 13``
     - with ``ffe_upd_en``, only tap ``FFE_PRE`` takes the update (gain
       gears)
   * - ``ffe_shift``
     - sec_adapt
     - sec_ffe
     - T0(i) + 6
     - FFE shift for residual i, 31 for a zero step
   * - ``ffe_hold_en``, ``ffe_hold_keep``
     - sec_adapt
     - sec_ffe
     - t + 1
     - first precursor hold on, and ``FFE_HOLD.SOURCE`` of cycle t
   * - ``ffe_hold_drift``
     - sec_adapt
     - sec_ffe
     - t + 1
     - ``FFE_HOLD.DRIFT`` and ``timing_lock`` of cycle t
   * - ``timing_settled``
     - sec_timing
     - sec_adapt
     - as held
     - settled(t), the loop has taken a decision, or its open count has
       read 4096, since it last started
   * - ``ffe_init``, ``dfe_init``, ``thp_init``
     - sec_adapt
     - sec_ffe, sec_slicer, sec_txhist
     - I + 4
     - one-cycle pulse, live bank to its initial value at the end of it
       (sec_ffe reads ``FFE_INIT.VALUE`` in the same cycle)
   * - ``cap_ahead``
     - sec_adapt
     - sec_diag
     - G - 1
     - high in the cycle before every decision cycle G
   * - ``cap_valid``, ``cap_index``
     - sec_adapt
     - sec_diag
     - G + 2
     - ``echo_grp_rd_data`` holds the group read for sample j,
       ``cap_index`` = j (32 bits, wrapping)
   * - ``diag_hold``
     - sec_diag
     - sec_adapt
     - decision cycle
     - echo updates of pair p dropped while bit p is high
   * - ``ovf_cancel``, ``ovf_fext``, ``adapt_frozen``
     - sec_adapt
     - sec_csr
     - any, as held
     - saturated canceller or FEXT update, frozen status
   * - ``m_decision``
     - sec_slicer
     - sec_timing
     - T0(n + 8) + 12
     - decision index and soft value of every pair for the phase detector
   * - ``train_state``, ``cfg_master``
     - sec_train, sec_csr
     - sec_timing
     - as held
     - state(t) and ``CTRL.MASTER``, which together give run(t)
   * - ``train_gear``, ``cfg_gain_gears``
     - sec_train, sec_csr
     - sec_adapt, sec_timing
     - as held
     - the gear of cycle t and ``GEAR_LEN_1.GAIN_GEARS``, which give the gain
       gears
   * - ``phase_code``
     - sec_timing
     - port, sec_csr
     - as held
     - P[23:17], read as ``PHASE.CODE``
   * - ``timing_lock``
     - sec_timing
     - sec_csr, sec_train
     - as held
     - ``STATUS.LOCK``, and the lock count of a slave in TRACK
   * - ``lock_lost``, ``ovf_timing``
     - sec_timing
     - sec_csr
     - any
     - one-cycle events, lock lost while the loop runs and integrator saturated
   * - ``train_state``
     - sec_train
     - sec_slicer (THP build)
     - as held
     - a training feedback update enabled in cycle G + 1 is made only if the
       state was EQUALIZE in G
   * - ``precoder_armed``, ``partner_armed``
     - sec_csr
     - sec_train
     - as held
     - ``STATUS.PRECODER_ARMED`` and ``LINK.PARTNER_ARMED``
   * - ``exchange_pass``
     - sec_train
     - sec_csr
     - ``T0(L)``
     - one-cycle pulse at the last beat L of EXCHANGE when TRACK follows,
       which starts the armed precoder swap
   * - ``set_ready``, ``set_ready_event``
     - sec_train
     - sec_csr
     - as held, first cycle of EXCHANGE
     - ``STATUS.SET_READY`` and the event of ``IRQ_STATUS.SET_READY``
   * - ``ovf_train``
     - sec_slicer
     - sec_csr
     - any
     - saturated training feedback update, ``IRQ_STATUS.OVF_THP``

The adapter numbers the errors on ``slc_error`` from the first
``m_decision`` beat after ``reset``, which carries decision -8, and a sample
index j is the decision index less 23.

An FFE update enabled in cycle ``T0(m + 8) + 13`` changes tap k by the step
formed from residual ``m + 8 - k`` when it passed the broadcast register,
with the shift presented in that cycle. With ``ffe_upd_main`` set in that
cycle only tap ``FFE_PRE`` changes. ``ffe_init`` takes precedence over
``ffe_hold_en``, which takes precedence over an exchange, which takes
precedence over an update. FFE tap k exchanges its banks at the end of cycle
``T0(M + SEC_FFE_PRE - 1 - k) + 6``.

The write, update and INIT enables of sec_adapt come straight from control
registers that ``reset`` clears. A write or update registered before
``reset`` therefore still lands at the end of cycle r, and none lands in a
later reset cycle. ``cap_ahead`` and ``cap_valid`` are held low while
``reset`` is high.

