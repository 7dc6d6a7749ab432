Decoding specification
======================

This document fixes the code, the scrambler, the CRC and the decoding
arithmetic closely enough that a fixed-point model written from it is
bit-exact with the RTL. Port formats are in the *Interface specification*.

Code
----

The code is quasi-cyclic with a base matrix of 8 rows and 72 columns and
circulant size Z. The shift values are held in the package ``tvn_code_pkg``
as ``BaseShift[row][col]`` for Z = 512, with -1 marking an empty block. At
another Z every shift is taken modulo Z. The package is the only copy of the
matrix. The C model, the NumPy model and the RTL all read it.

Block (r, c) with shift s connects check r Z + i to codeword bit
c Z + ((i + s) mod Z) for every lane i. Codeword bit n lies in column n / Z at
lane n mod Z.

.. list-table::
   :header-rows: 1

   * - Columns
     - Content
     - Weight
   * - 0 to 63
     - Information bits
     - 4
   * - 64
     - Parity, blocks in rows 0, 3 and 7 with shifts a, 0, a
     - 3
   * - 65 to 71
     - Parity, column 65 + i has identities in rows i and i + 1
     - 2

The matrix has 273 blocks and no 4-cycles at Z = 512 or Z = 64. In every row
the blocks in even and in odd columns differ in count by at most one.
``scripts/gen_code.py`` constructed it from a fixed seed and checks these
properties. The rank of the parity part and systematic encoding are checked
with galois by the model tests.

Encoding
~~~~~~~~

Let lambda_r be the syndrome of row r over the information columns alone. The
sum of all rows gives parity column 64 as p64 = lambda_0 + ... + lambda_7,
because the weight-3 column sums to the identity. Column 65 is then
lambda_0 + P^a p64, where P^a rotates so that lane i takes lane (i + a) mod Z,
and column 65 + i + 1 is lambda_(i+1) + p(65+i) for i up to 5, with row 3
also adding p64. The parity part is invertible for every Z.

Information layout
------------------

The K = 64 Z information bits carry K - 32 user bits followed by a CRC-32.
The whole K bits are scrambled before encoding.

CRC-32
~~~~~~

The CRC covers information bits 0 to K - 33 in increasing order. The register
c starts at 0xFFFFFFFF. For each bit b, f = c[31] xor b, then c is shifted left
by one and, when f is 1, xored with 0x04C11DB7. The CRC is the final c xor
0xFFFFFFFF. Information bit K - 32 + i holds CRC bit 31 - i.

Scrambler
~~~~~~~~~

The scrambler is a 32-bit Fibonacci LFSR for x^32 + x^22 + x^2 + x + 1. The
state s is loaded with the seed {1, page_addr[23:0], die[4:0], cw_index[1:0]}
(most significant bit first), which is never zero. Each step outputs s[31],
then shifts s left by one and feeds s[31] xor s[21] xor s[1] xor s[0] into
s[0]. Information bit n is xored with the output of step n, for n = 0 to K - 1.
Descrambling is the same operation.

Figures of a hard read
----------------------

For a burst of N bits the syndrome unit reports:

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
   * - zero count
     - Number of bits equal to 0.
   * - ones count
     - N minus the zero count.
   * - syndrome weight
     - Number of unsatisfied checks among the 8 Z checks.
   * - zero syndrome
     - Syndrome weight is zero.

The erased test (zero count at most ``ERASED_THRESHOLD``) comes before the
syndrome test.

LLR mapping
-----------

The channel LLR is a 4-bit two's complement value. A positive LLR favours bit
0. The mapper selects the table of the request's page type, wordline group and
decode depth, and maps each cell's input value v to nibble v of that table. A
hard decode uses v = the read bit, the 2-bit soft decode the number of its 3
reads that returned 1, and the 3-bit soft decode the number of its 7 reads that
returned 1. A table value of -8 is used as -7, so every channel LLR lies in
-7 to +7.

The channel hard decision of a bit is 1 when its LLR is negative and 0
otherwise.

Layered offset min-sum
----------------------

Notation: L(n) is the channel LLR of bit n, A(n) its APP value, and R(e) the
check-to-variable message of edge e, where an edge is one lane of one block.
sat(x, m) limits x to -m to +m.

Start of a decode: A(n) = L(n) and R(e) = 0 for every edge. The APP value is
7 bits and saturates at +-63. A message is a sign and a 3-bit magnitude.

One iteration processes layers 0 to 7 in order. Layer r treats the blocks of
row r in increasing column order, block position k = 0, 1, ... For each check
i of the layer and each of its edges e at position k, to bit n:

#. Q(k) = sat(A(n) - R(e), 63).
#. Over all positions of the check, m1 is the smallest |Q|, k1 the lowest
   position holding it, m2 the smallest |Q| over the other positions, and
   S the xor of the signs, where the sign of Q is 1 when Q is negative.
#. With offset beta from ``MS_CONFIG``, the magnitudes are
   M1 = min(7, max(0, m1 - beta)) and M2 = min(7, max(0, m2 - beta)).
#. The new message of position k has magnitude M2 when k = k1 and M1
   otherwise, and sign S xor sign(Q(k)). A magnitude of zero gives R = 0.
#. A(n) = sat(Q(k) + R(e), 63), and R(e) takes the new message.

Every layer sees the APP values left by all earlier layers. The RTL pipelines
layers but its result equals this sequential order exactly.

Stop rule and iteration count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hard decision of bit n is 1 when A(n) is negative. For each layer two
flags are formed:

* satisfied: every check of the layer is satisfied by the hard decisions of
  the APP values as read at the start of the layer (before its update);
* stable: no hard decision changed in the layer's update.

A counter counts consecutive layers that are both satisfied and stable. It
starts at zero for each decode, runs across iteration boundaries, and is
cleared by any other layer. When it reaches 8 after a layer, the hard
decisions form a codeword and the decode stops with success. The iteration
count reported is the number of the iteration, from 1, in which that layer
lies.

When iteration ``limit`` ends without success, the decode fails with the
iteration count equal to the limit. The limit is the one of the job's depth
from ``ITER_LIMITS``, clamped to 1 to 20. The core's cap is 20 iterations.

A successful decode delivers the hard decisions of columns 0 to 63. Its
corrected-bit count is the number of bits n in 0 to N - 1 whose hard decision
differs from the channel hard decision.

Preemption of a soft decode by a hard one at an iteration boundary changes no
state of either decode and no result.
