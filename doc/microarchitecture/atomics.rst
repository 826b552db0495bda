Far atomics ALU
===============

Atomics are performed in the L2 slice by ``wbl_atomic_alu``, a three-stage pipeline
placed after the slice's data read. The slice presents one element per cycle with its
old value, operand and compare value. Exactly three cycles later the ALU returns the
value to write back, a write flag and the old value for the response. The pipeline has
no backpressure and no stall, so a request is never held inside it. The tag check of an
atomic is made in the slice before the ALU, and a request that fails it never enters the
pipeline.

.. code-block:: text

   s_old, s_operand,      stage 1                stage 2               stage 3
   s_compare, s_op  --+-> low add,          -->  high add,        -->  result      --> m_new
                      |   half compares,         min/max select,       register        m_write
                      |   compare equal          logic ops, mask                       m_old, m_tag
                      |
                      +-> wbl_fp32_add:     -->  add or subtract, -->  normalize,  --> (m_new on FADD)
                          order, align           leading zeros         round

Integer operations finish in stage 2 and are carried through stage 3 unchanged. FP32 add
runs beside them in its own unit (``wbl_fp32_add``) and its sum replaces the integer
result at the output when the request was an FADD. Pipeline valid and write flags are
reset. Data registers are loaded only when their stage holds a request and are not
reset.

Ports
-----

Widths follow ``wbl_defs.vh``. All inputs are sampled on the rising edge of ``clk``
with ``s_valid``, and every output is valid three cycles later with ``m_valid``.

=================  ===  =======  =======================================================
Signal             Dir  Bits     Meaning
=================  ===  =======  =======================================================
``clk``            in   1        Slice clock
``rst_n``          in   1        Synchronous active-low reset
``s_valid``        in   1        Request present this cycle
``s_op``           in   4        Atomic opcode (``WBL_AMO_*``)
``s_wide``         in   1        64-bit element when 1, 32-bit element when 0
``s_old``          in   64       Element as read from the line (bits 31:0 for 32-bit)
``s_operand``      in   64       Operand from request data bits 63:0
``s_compare``      in   64       Compare value of CAS from request data bits 127:64
``s_tag``          in   TAG_W    Slice routing tag, returned unchanged
``m_valid``        out  1        Result present
``m_new``          out  64       Value to write into the element
``m_write``        out  1        Element must be written
``m_old``          out  64       Old value, returned to the SM in response data 63:0
``m_tag``          out  TAG_W    Routing tag of the request
=================  ===  =======  =======================================================

The parameter ``TAG_W`` sets the width of the routing tag (16 by default).

Operations
----------

The old value is *a*, the operand *b* and the compare value *c*. For a 32-bit element
only bits 31:0 of each input are used, and bits 63:32 of ``m_new`` and ``m_old`` are
zero. Every operation returns the old value unchanged in ``m_old``.

==========  ======  ======================================  ============================
Opcode      Value   New value                               ``m_write``
==========  ======  ======================================  ============================
ADD         0       *a* + *b*, modulo the element width     1
SMIN        1       smaller of *a*, *b* as signed           1
SMAX        2       larger of *a*, *b* as signed            1
UMIN        3       smaller of *a*, *b* as unsigned         1
UMAX        4       larger of *a*, *b* as unsigned          1
AND         5       *a* AND *b*                             1
OR          6       *a* OR *b*                              1
XOR         7       *a* XOR *b*                             1
XCHG        8       *b*                                     1
CAS         9       *b*                                     1 when *a* equals *c*
FADD        10      FP32 sum *a* + *b* (32-bit only)        1
==========  ======  ======================================  ============================

When ``m_write`` is low the slice must leave the element unchanged. It still returns
``m_old`` to the SM, which compares it with its own compare value to learn that the swap
failed. Opcodes above FADD and a wide FADD are malformed and are stopped by the L1. The
ALU returns ``m_write`` low for an opcode above FADD, and it treats a wide FADD as a
32-bit one.

FP32 add
--------

FADD follows IEEE 754 binary32 addition with round to nearest, ties to even. Subnormal
inputs and results are computed exactly and are never flushed to zero. NaN and infinity
handling is fixed as follows.

* Any NaN input, signaling or quiet, gives the default NaN ``0x7FC00000``. The payload and
  sign of an input NaN are not propagated.
* The sum of two infinities of opposite sign gives the default NaN.
* An infinity plus a finite value, or plus an infinity of the same sign, gives that
  infinity.
* A sum that rounds beyond the largest finite value gives an infinity of the sum's sign.
* An exact zero sum is +0, except that (-0) + (-0) is -0.

No exception flags are produced.

The unit uses a 28-bit significand datapath: a carry bit, the 24-bit significand and
guard, round and sticky bits. Stage 1 shifts the significand of the operand with the
lower exponent right by the exponent difference, capped at 27, and folds every bit
shifted out into the sticky bit. A 31-bit compare of the two encodings runs beside the
shifter and picks the operand of larger magnitude, which sets the sign of the result.
When both exponents are equal nothing is shifted, and the compare only decides which
significand is subtracted from which. Stage 2 adds or subtracts the aligned
significands, so a subtraction never goes negative, and counts the leading zeros of the
result. Stage 3 shifts the sum left by the leading-zero count less one, but never below
a biased exponent of 1, so a result too small for a normal number leaves the shifter as
a subnormal. A carry out shifts the sum right by one instead. Rounding increments the
fraction, and a carry out of the fraction increments the exponent field. A significand
overflow therefore moves to the next binade, and a subnormal that rounds up to the
smallest normal number gets exponent 1.

Timing
------

Each stage holds at most one 32-bit add or compare in series, to fit the 1.74 ns cycle
of 575 MHz. A 64-bit add is split into its low half in stage 1 and its high half with the
carry in stage 2. A 64-bit compare is made of two 32-bit compares in stage 1, combined in
stage 2. The FP32 path places alignment, addition and normalization with rounding in
separate stages. Its stage 3 contains a 5-bit compare, a 27-bit shifter and the
rounding increment in series. The increment is written with one AND tree per fraction
bit to keep it off a ripple carry chain. The outputs come from stage 3 flops, except
``m_new``, which passes one 2:1 select between the integer and FP32 results.

With the slow-corner (SS) ASAP7 libraries and no wire load, a Yosys mapping of the unit
has about 4,000 cells. The longest stage is the FP32 stage 3 at about 1.5 ns. The FP32
stage 1 uses about 1.4 ns from the inputs, so the inputs must come from flops.

Rules for the slice
-------------------

* Every input must be driven from a flop of the slice, with no RAM output or select
  logic in front of the ALU.
* The ALU result of an element must be written before a later request reads that line,
  because the pipeline has no forwarding path of its own.
* Only an atomic that has passed its tag check may be presented. A mismatch makes no
  update in either check mode.
* A parked atomic performed on fill data uses the same ports, with the fill data as the
  old value.
* A reset drops every request in the pipeline without a result.

Verification
------------

The unit testbench ``tb_amo`` drives one request per cycle, with and without idle gaps,
and checks every output against a reference model in the testbench. Expected FP32 sums
come from a vector file that ``dv/amo/gen_vectors.py`` writes at build time with Berkeley
SoftFloat (the ``softfloatpy`` package), with every NaN result replaced by the default
NaN. The file covers random encodings, operands with close exponents, subnormal inputs
and results, signed zeros, infinities, quiet and signaling NaNs, exact ties, massive
cancellation and overflow. Integer operations are checked with signed and unsigned
extremes, carries across bit 31 and bit 63, CAS compare values that differ only in the
upper half, and random upper bits on 32-bit requests. The bound checker
``wbl_atomic_alu_chk`` asserts the fixed latency, the tag passthrough, the CAS write flag,
the returned old value and the zero upper half of 32-bit results.

=========  ===============================================================================
Test       Content
=========  ===============================================================================
``int``    Every integer opcode on every pair of corner values at both widths, then
           random requests back to back and with gaps
``fp32``   Every FP32 vector, back to back and then with gaps
``mixed``  FP32 and integer requests interleaved every cycle, and a reset with a request
           in flight
=========  ===============================================================================

The FP32 tests take the vector file with ``+vectors=<path>``. The file must be written
first with ``python3 dv/amo/gen_vectors.py <dir>``, which places ``fp32_add.hex`` in
that folder.
