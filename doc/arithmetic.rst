Arithmetic
==========

Every number that Goby-FHE writes is an exact function of the job's inputs,
the parameter image and the key b-halves in memory. Each coefficient is a
residue in [0, q), every intermediate value is defined below as an exact
integer or residue, and there is no rounding choice left to an implementation.
An implementation is correct when it matches the reference model bit for bit,
and you can build your own from this guide alone.

Notation: ``[x]_q`` is the residue of x in [0, q). ``N = 2^n`` is the ring
degree, the Q primes are ``q_0`` to ``q_L`` and the special primes are
``p_0`` to ``p_{K-1}`` with ``P = p_0 ... p_{K-1}``. Basis index m numbers
them as in the image, Q primes first. A job at level l works on ``q_0`` to
``q_l`` and ``Q_l = q_0 ... q_l``. Polynomials live in ``Z[X]/(X^N + 1)``, and
a limb is one polynomial reduced mod one prime. The memory format of limbs is
given in the Interface specification, section Memory layout.

Residues and Barrett reduction
------------------------------

Every prime satisfies ``2^35 < q < 2^36`` and ``q = 1 mod 2N``, and its
Barrett constant is ``mu = floor(2^72 / q)``, which is below ``2^37``. A
product of two residues is below ``(q-1)^2 < 2^72``. The reference reduction
of such an x is

``t = floor(floor(x / 2^35) * mu / 2^37)``, ``r = x - t*q``,

followed by at most two subtractions of q, which leave r in [0, q). The model
self-test counts the subtractions for the largest primes of every ring degree
and for ``x = (q-1)^2`` and never sees more than two. A pipelined multiplier
may reduce in another way, but its output must be the residue.

Basis conversion sums (below) are reduced once from their exact value, which
is below ``13 * 2^72 < 2^76``, so their result is also the plain residue of the
sum.

Number-theoretic transform
--------------------------

Let ``psi`` be the image's primitive 2N-th root of unity for prime q
(``psi^N = q-1``), and ``bitrev_n(j)`` the reversal of the n low bits of j.
The forward transform takes a limb ``a_0 ... a_{N-1}`` in natural order and
returns

``A_j = a(psi^(2*bitrev_n(j) + 1)) mod q`` for ``j = 0 ... N-1``.

This is the merged negacyclic Cooley-Tukey transform with bit-reversed
output. With ``w_k = psi^bitrev_n(k)`` it runs, for ``m = 1, 2, 4, ... N/2``
and ``t = N/(2m)``, the butterfly ``(u, v) -> (u + w_{m+i}*v, u - w_{m+i}*v)``
on the pairs ``(j, j+t)`` with ``2it <= j < 2it + t``.

The inverse transform is Gentleman-Sande from bit-reversed input to natural
output. For ``m = N/2, N/4, ... 1`` and ``t = N/(2m)`` it maps
``(u, v) -> ((u + v)/2, (u - v)*w'_{m+i}/2)`` with
``w'_k = (psi^-1)^bitrev_n(k)``. Halving is multiplication by
``(q+1)/2``, so it needs no multiplier (add q to an odd value and shift).
Because every stage halves both outputs, the inverse needs no final scaling
by ``N^-1``, and it is the exact inverse: NTT then INTT returns the input
bit for bit, and so does INTT then NTT.

Point-wise products of two NTT-form limbs are NTT-form limbs of the
negacyclic product.

For ``N > 2^12`` the hardware runs the transform in four steps. The limb is
an ``(N/4096) x 4096`` matrix in row order. Phase A runs the first n-12
stages on column blocks and phase B the last 12 stages on each row, and the
inverse runs phase B first and phase A last. The merged twiddles already
contain the four-step factors. This is only an order of the same butterflies
and gives the same result.

Digits
------

The digits of a key set are fixed by its dnum and ``l_max``. A job at level l
splits its l+1 limbs into digits of

``alpha = ceil((l+1)/dnum)`` limbs, and uses ``beta = ceil((l+1)/alpha)``
digits.

Digit j holds limbs ``j*alpha`` to ``min((j+1)*alpha, l+1) - 1``, so the last
digit can be shorter. Call its limb count ``alpha_j`` and the product of its
primes ``Q_j``. No divider is needed: alpha is the smallest a in 1 to 12 with
``dnum*a >= l+1``, and beta the smallest b with ``b*alpha >= l+1``, so twelve
comparisons made in parallel give each. A job is accepted only when its
alpha equals ``ceil((l_max+1)/dnum)`` of its key set, so the digits of the
job are the key set's digits cut at limb l.

ModUp
-----

ModUp extends the input x of digit j from ``Q_j`` to the job's whole basis,
the other Q limbs up to l and then the K special limbs. The input arrives in
NTT form. The digit's own limbs are taken through the INTT, and for each own
limb i

``y_i = [x_i * [(Q_j/q_i)^-1]_{q_i}]_{q_i}``.

Each target t (in that order) is one reduction of the exact integer sum

``conv_t = [ sum_i y_i * [Q_j/q_i]_{q_t} ]_{q_t}``,

and the target is then taken through the NTT. The extended digit consists of
the own limbs, taken unchanged from the NTT-form input, and the transformed
targets.

As an integer, ``sum_i y_i * (Q_j/q_i)`` equals ``[x]_{Q_j} + e*Q_j`` with
``0 <= e < alpha_j`` in every coefficient, because each of its alpha_j terms
is below ``Q_j``. All targets are residues of this one integer, called the extended
digit ``ext_j``. The cross-check verifies this invariant by the Chinese
remainder theorem.

Key inner product
-----------------

For every limb m of the extended basis (``q_0`` to ``q_l``, then the special
primes),

``acc0_m = [ sum_j ext_{j,m} * b_{j,m} ]_{q_m}`` and
``acc1_m = [ sum_j ext_{j,m} * a_{j,m} ]_{q_m}``,

point-wise in NTT form, over the beta digits used. ``b_{j,m}`` is limb m of
digit j of the key b-half in memory and ``a_{j,m}`` the expanded a-half
below. The digit's own limbs come from the NTT-form input. The order of the
sum does not matter.

ModDown
-------

ModDown divides each accumulator by P and adds a term c. The c0 path adds
c0, and the c1 path adds c1 when ADD_C1 is set and nothing otherwise. Two
forms exist.

The plain form (RESCALE clear) takes the K special limbs of the accumulator
through the INTT and converts them from P to ``q_0 ... q_l`` with the rule of
ModUp (``y_k = [x_k * [(P/p_k)^-1]_{p_k}]_{p_k}`` and one reduction of
``sum_k y_k * [P/p_k]_{q_i}``). Each ``conv_i`` is taken through the NTT and,
for ``i <= l``,

``out_i = [(acc_i - conv_i) * [P^-1]_{q_i} + c_i]_{q_i}``.

The fused form (RESCALE set) also divides by ``q_l``. It first forms, on the
``q_l`` limb,

``acc'_l = [acc_l + [P]_{q_l} * c_l]_{q_l}``

for the c0 path and, with ADD_C1, the c1 path (without ADD_C1 the c1 path
keeps ``acc_l``). The K special limbs and ``acc'_l`` go through the INTT and
are converted from ``P*q_l`` (K+1 sources, ``q_l`` last) to
``q_0 ... q_{l-1}``. After the NTT of each ``conv_i``, for ``i < l``,

``out_i = [(acc_i - conv_i) * [(P*q_l)^-1]_{q_i} + c_i * [q_l^-1]_{q_i}]_{q_i}``,

with the c term zero on the c1 path without ADD_C1.

Every constant is a product, mod the target prime, of entries
``[q_k^-1]_{q_t}`` of the image's pairwise table and of residues
``[q_k]_{q_t}``. For a source set S and ``s`` in S,
``[(S/s)^-1]_s`` is the product of the table entries ``(k, s)`` for k in S
other than s, and ``[S/s]_{q_t}`` is the product of ``[q_k]_{q_t}`` over the
same k. ``[P^-1]_{q_i}`` is the product of the entries ``(p_k, q_i)`` and
``[P]_{q_l}`` the product of ``[p_k]_{q_l}``. Since ``q_k < 2*q_t``,
``[q_k]_{q_t}`` is ``q_k`` or ``q_k - q_t``.

Job results
-----------

Let ``out_limbs`` be l with RESCALE and l+1 without. A KS job with input x
(d2 or c1) writes ``c0' = ModDown(acc0, c0)`` at DEST and
``c1' = ModDown(acc1, c1 or nothing)`` at ``DEST + out_limbs*4.5N``, each
``out_limbs`` limbs in NTT form.

Rotation r of a ROT job uses key set ``KEYSET + r`` with Galois element k.
It applies the automorphism ``sigma_k`` to every limb of every extended digit
and of c0, and then runs the key inner product and ModDown as above with no
c1 term:

``output r = ModDown( sum_j sigma_k(ModUp_j(c1)) * key_{r,j} ) + sigma_k(c0)``.

The ModUp of c1 is computed once for all rotations. Computing it again for
each rotation gives the same bits. Note that ``ModUp_j(sigma_k(c1))`` would
not: the automorphism negates some coefficients, which changes the excess e
of the extended digit.

Automorphisms
-------------

``sigma_k`` maps ``a(X)`` to ``a(X^k)`` for odd k in [1, 2N). In coefficient
form, coefficient i moves to ``[i*k]_{2N}`` and is negated when that is N or
more (subtract N from the position). In NTT form it is a pure index
permutation:

``out_j = in_{bitrev_n(((2*bitrev_n(j) + 1)*k mod 2N - 1) / 2)}``,

because output j holds the value at ``psi^(2*bitrev_n(j)+1)``. k = 1 is the
identity. The map moves whole lines: the 256 outputs of line L (indices
``256L`` to ``256L + 255``) all come from one source line, and output lane u
reads source lane w with ``bitrev_8(w) = [v_L + k*bitrev_8(u)]_256`` for a
constant ``v_L`` of the line. The image legality check requires an odd k below 2N in every used
key set, so KS key sets normally carry k = 1.

Key a-halves
------------

The a-halves are not in memory. Limb m of digit j of key set s is expanded
from the SHAKE128 output stream (FIPS 202) of the 34-byte message
``seed_m || s || j``, where ``seed_m`` is the image's 32-byte seed of basis
limb m and s and j are one byte each. The stream is cut into consecutive
5-byte chunks, continuing across the 168-byte block boundaries. Each chunk is
read little-endian, masked to its low 36 bits and kept if it is below
``q_m``. The first N kept values, in order, are the limb's coefficients in
NTT form (coefficient j at NTT index j).

A chunk is kept with probability ``q_m/2^36``. Each of the 24 expansion lanes
produces 168 bytes per Keccak-f permutation of 24 rounds, one round per cycle,
so the 24 lanes together produce 168 bytes per cycle. The expansion time of
one key switch is therefore about

``dnum*(l+1+K)*N*5 / (168*q/2^36)`` cycles,

with q the typical prime. When a job uses fewer digits (beta < dnum), use beta
in place of dnum. For N = 2^13, l+1 = 24, K = 8, dnum = 3 and primes just
under 2^36 this is 23,406 cycles.

Key b-halves
------------

The host builds the b-halves in NTT form for the digit partition of the key
set's ``l_max`` (digits of ``ceil((l_max+1)/dnum)`` limbs). For digit j and
every basis limb m, with one small error polynomial ``e_j`` per digit,

``b_{j,m} = [ -a_{j,m}*s + e_j + [P]_{q_m} * g_{j,m} * s' ]_{q_m}``,

where ``g_{j,m}`` is 1 when m is a Q limb of digit j and 0 for every other Q
limb and every special limb. This is the gadget ``g_j`` that is 1 mod the
primes of digit j and 0 mod the other Q primes, multiplied by P, so its
special limbs vanish. The target secret ``s'`` is ``s^2`` for
relinearization and ``sigma_k(s)`` for a rotation by k. Limbs m from
``l_max+1`` to L are stored but never read. A job at a lower level with the
same alpha uses a prefix of these digits, for which the same g applies.

The reference generator draws s ternary with Hamming weight h = 64 and each
coefficient of ``e_j`` from the centered binomial distribution of parameter
21, so ``|e| <= B = 21``.

Error bound
-----------

The bound follows from three facts. The extended digits ``ext_j`` have
coefficients in ``[0, alpha_j*Q_j)``, and the gadget makes the key inner
product satisfy ``acc0 + acc1*s = P*x*s' + E mod Q_l*P`` with
``E = sum_j ext_j*e_j``, so ``|E| <= N*B*sum_j alpha_j*Q_j``. ModDown divides
by its modulus R (P, or ``P*q_l`` in the fused form) after subtracting a
conversion that equals the accumulator's residue mod R plus ``v*R``, with
``0 <= v < K`` (``v <= K`` in the fused form). The residue divided by R is
below 1, and the c1' terms are multiplied by s, whose coefficients sum to h
in absolute value.

Let ``D = c0' + c1'*s - T`` over the output basis, taken coefficient-wise in
``(-M/2, M/2]`` for the output modulus M. For relinearization
``T = c0 + c1*s + d2*s^2``, without ADD_C1 the c1 term is left out, and for
rotation r ``T = sigma_k(c0) + sigma_k(c1)*sigma_k(s)``. Then every
coefficient satisfies

plain ModDown: ``|D| <= N*B*(sum_j alpha_j*Q_j)/P + K*(1 + h)``,

fused ModDown: ``|D| <= 1/2 + N*B*(sum_j alpha_j*Q_j)/(P*q_l) + (K+1)*(1 + h)``,

where in the fused case T is replaced by ``round(T/q_l)`` with T taken
coefficient-wise in ``[0, Q_l)`` (any other representative changes the
quotient by a multiple of ``Q_{l-1}``, and because ``q_l`` is odd there is
never a tie). h is ``||s||_1``, the Hamming weight for a ternary secret, and
B is the largest error coefficient. The sums run over the digits the job
uses.

The first term matters only when a digit is nearly as large as P (dnum = 1
with alpha = K, for example). With the generator's distributions and K = 12
the bound is 780 (plain) and 845 (fused) wherever the digits are smaller than
P, and the model's jobs show errors of about 90 to 120 at N = 2^12 and about
200 at N = 2^13. A wrong result is uniform mod M and misses the bound by many
orders of magnitude.

Parameter images and footprint
------------------------------

The image layout, its CRC-32 (that of zlib) and its legality checks are
specified in the Interface specification, sections Parameter image and Image
checks. The footprint rule that sets TOO_LARGE is given in the
Microarchitecture guide, section Footprint.

Reference model
---------------

The transaction-level model is in ``dv/model`` (namespace ``gbm``, header
``gb_model.h``). It runs a whole descriptor, from launch checks to status
record, on a sparse byte memory. The top-level testbench links it, and you
can call its parts on their own.

.. list-table::
   :header-rows: 1

   * - entry
     - use
   * - ``Memory``
     - sparse memory, packed limb and polynomial load and store, segment files
   * - ``Desc``, ``Record``
     - descriptor and status record fields, encode and decode
   * - ``Engine(ksr, spad_rows)``
     - eight slots; ``param_load``, ``run_job`` with an ``ErrorOracle``,
       ``slot_valid``, ``active_image``, ``generation``
   * - ``ErrorMap``
     - an ``ErrorOracle`` of read and write ranges that answer SLVERR or
       DECERR
   * - ``Image``, ``check_image``
     - image encode and decode, CRC and legality with the first failing code
   * - ``barrett_reduce``, ``ntt``, ``intt``, ``ntt_point``
     - residues and transforms
   * - ``modup_digit``, ``bconv_ystep``, ``bconv_target``,
       ``key_inner_product``, ``ql_prestep``, ``moddown``
     - the steps of this guide
   * - ``expand_key_a``, ``shake128``, ``crc32``, ``automorphism_ntt``
     - key expansion, hashes and automorphisms
   * - ``build_image``, ``store_keyset``, ``build_key_b``, ``find_ntt_primes``
     - parameter and key builders

The model reports a read error on the first failing limb in the order input,
c0, c1, then key limbs by digit and basis index, with the worst response of
that limb. It asks the oracle about key reads with port 1. Because the
hardware may read a key limb on either key port and may see several errors in
another order, compare only the port class when a job has more than one
failing read.

``gbm_cli run SCRIPT`` drives the model from a text script, one command per
line: ``engine KSR SPAD_ROWS``, ``mem-load FILE``, ``mem-save FILE ADDR LEN
...``, ``err-read PORT ADDR LEN RESP``, ``err-write ADDR LEN RESP``,
``err-clear``, ``job QUEUE INDEX DESC_ADDR`` (prints the record), ``slot S``,
``modup SLOT LEVEL DNUM DIGIT INPUT NTT_OUT COEFF_OUT``, ``ntt`` and ``intt
SLOT M ADDR``, ``kexp SLOT KEYSET DIGIT M ADDR``, ``auto SLOT K ADDR LIMBS``
and ``crc ADDR LEN``. A segment file is a list of records of a 64-bit
address, a 64-bit length and the bytes.

``dv/py/gen_params.py`` writes NTT-friendly prime tables, key-expansion test
vectors and complete cases (image, secret, keys and inputs as a segment file
with a JSON manifest). ``dv/py/gbref.py`` holds an independent Python version
of every step above.

Checks
------

``make test-model`` builds the model and its command line tool, runs the C++
self-test and then ``dv/py/check_model.py``, which checks the model against
Python integers, ``hashlib.shake_128`` and ``zlib.crc32``. It takes about
40 seconds on one core and ends with 175 passed, 0 failed. It covers:

* Barrett reduction against division for the largest primes of every ring
  degree, with ``(q-1)^2`` among the inputs;
* the prime search and roots against the generator's table;
* the NTT against direct evaluation, NTT then INTT and INTT then NTT from
  N = 2^12 to 2^16, and the negacyclic product rule, in C++ and in Python;
* limb packing, the CRC-32 check value, SHAKE128 test values and key
  expansion against vectors and limbs from hashlib;
* automorphisms in NTT form against coefficient form, and their line and
  lane structure;
* every legality code, the lowest code winning, ignored unused records, CRC
  and read errors, and generations that stay after a failed load;
* the ModUp excess, a multiple of ``Q_j`` in ``[0, alpha_j)``, in C++ for
  two-prime digits and by CRT in Python for dnum 1 and 3 with a short last
  digit;
* key switches that decrypt within the error bound: dnum 1, 2 and 3, levels 1
  to 11, short last digits, the fused form at K = 12, a job without ADD_C1, a
  rescale at level 1 and three hoisted rotations;
* bit-exact Python recomputation of the fused job at K = 12 with a short last
  digit, the level-1 rescale, a plain job with a short digit and a
  two-rotation job;
* rotations of an encrypted message (c0 = -c1*s + 2^56*m + e) that decrypt
  within the error bound to sigma_k of the message and decode to it exactly,
  plain and fused;
* the footprint of rotation jobs, the same for every R, with the largest
  rotation job fitting the full scratchpad;
* every launch check in order, read and write errors, and rotation outputs
  written before a key error.

``make test-model-long`` runs the relinearization sweep of the first use
case on the model alone, at N = 2^12 and 2^13: every level from 1 to 24 with
dnum 1, 2, 3, 4 and 6, K = 12 and a fused rescale. Each legal combination
must decrypt within the fused bound, checked limb by limb (the expected
``round(T/q_l)`` is ``(T - r)*[q_l^-1]`` with r the centered residue of T mod
``q_l``), and the 14 combinations with alpha above K must be rejected. It
takes about 85 seconds and ends with 246 passed, 0 failed.

The generated inputs in ``dv/tests/cases`` (prime tables and key expansion
vectors) name the command that made them in their first line.
