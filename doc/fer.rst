===================================
Quinebaug-LDPC Frame Error Rate
===================================

1. Channel
==========

The frame error rate (FER) runs draw their frames from a flash cell model. Every
codeword bit is stored as a read voltage v drawn from a Gaussian distribution
centred on +1 V for a 0 and on -1 V for a 1. The standard deviation sigma is
chosen so that the hard read, which returns 1 when v is below 0 V, errs with the
requested raw bit error rate (RBER), that is Q(1 / sigma) = RBER. At RBER 1.8e-2
sigma is 0.4769 V.

Soft plane k is a further read at +t_k and -t_k and returns 1 when the
magnitude of v exceeds t_k, so a bit with more soft planes set was read further
from the hard threshold and is more reliable. SOFT1 returns plane 1, SOFT2 planes 1 and 2, and SOFT3
all three. The thresholds are given in Table 1.

.. table:: Table 1. Soft-read thresholds

   =====  =========
   Plane  t_k
   =====  =========
   1      0.15 V
   2      0.30 V
   3      0.55 V
   =====  =========

The thresholds are fixed in volts, as the read offsets of a flash part are. They
were placed to maximize the mutual information between a stored bit and its
SOFT3 read near the SOFT3 waterfall of the default code. On a 0.02 V grid the
best placement gives 0.9353 bit at RBER 1.6e-2 and 0.9222 bit at 1.94e-2, and
the thresholds of Table 1 give 0.9352 and 0.9221 bit. SOFT1 and SOFT2 use the
innermost planes and were not placed separately.

Hard-read runs use a binary symmetric channel in which every bit flips with
probability RBER. Its errors have the distribution of the hard read of the cell
model but come from a different draw sequence, so hard sweeps made before the
soft channel existed still repeat.

Every frame draws its information bits and its channel from its own generator,
seeded from the run seed and the frame index. A frame therefore does not depend
on the thread count or on the program that makes it.

2. Region LLRs
==============

The table index of a bit is (h x 4) + n, where h is its hard read and n the
number of its soft planes that are 1 (Quinebaug-LDPC Interface, section 4.3).
Each index stands for an interval of voltage, and its exact channel LLR is
ln(P0 / P1), where P0 and P1 are the probabilities of that interval for a stored
0 and a stored 1. Table 2 gives the SOFT3 intervals and their LLRs at two
RBERs. Index 4 + n covers the mirror image of index n and has the negated LLR.

.. table:: Table 2. SOFT3 regions and exact LLRs

   =====  ===================  ==============  ===============
   Index  Interval of v        LLR at 1.8e-2   LLR at 1.94e-2
   =====  ===================  ==============  ===============
   0      0 to 0.15 V          0.65            0.64
   1      0.15 to 0.30 V       1.96            1.91
   2      0.30 to 0.55 V       3.65            3.55
   3      above 0.55 V         7.27            7.10
   =====  ===================  ==============  ===============

For a hard read the two LLRs are +ln((1 - RBER) / RBER) and its negation.

3. Sum-Product Reference
========================

ref/spa.py decodes by floating-point belief propagation with a flooding
schedule and the tanh rule at the checks, in double precision. It is vectorized
with NumPy over the edges and over batches of 16 frames, and the batches are
spread over worker processes. A check-to-variable message is limited only where
the product of tanh values rounds to 1 in double precision, at about 37.4.

Passes are counted as in the model. Pass 0 checks the hard decisions of the
channel LLRs, and every later pass runs one check update and one bit update and
then checks the syndrome. A frame stops at the first pass with a zero syndrome,
and the iteration cap is the last pass index that may run. In both decoders a
frame fails when it ends with a nonzero syndrome or with data bits that differ
from the codeword, and a zero syndrome with wrong data bits is also counted as a
miscorrection.

Both decoders see the same frames. For every RBER point spa.py runs
``qld_ref sense``, which writes every frame as one byte a bit (table index in
bits 2:0, codeword bit in bit 3) after a header line that carries the model's
region LLRs. spa.py checks those LLRs against its own computation to a relative
1e-9 and feeds them to the decoder. Both programs print a digest of the frame
bytes for every point, and make fer fails unless every digest matches.

4. Decoder Settings
===================

The model runs with the programmable values of Table 3 and MSG_W = 5. The LLR
table is the exact SOFT3 region LLRs at RBER 1.8e-2 rounded to integers.

.. table:: Table 3. Tuned values

   ============  ==========================
   Value         Setting
   ============  ==========================
   LLR table     1, 2, 4, 7, -1, -2, -4, -7
   Offset O      1
   v2c limit L   15
   ============  ==========================

Table 4 gives the candidates that chose these values. Each threshold was
measured by make fer-tune with 500 frames a point at ten RBERs from 1.0e-2 to
1.9e-2 and iteration cap 20. These figures rank the candidates, and the finer
sweep of section 5 places the chosen one about 1% lower.

.. table:: Table 4. Tuning runs (make fer-tune)

   ==========================  ======  =====  ============
   LLR table                   O       L      Threshold
   ==========================  ======  =====  ============
   6, 6, 6, 6, -6, -6, -6, -6  1       15     below 1.0e-2
   1, 2, 4, 7, -1, -2, -4, -7  0       15     1.529e-2
   1, 2, 4, 7, -1, -2, -4, -7  1       15     1.814e-2
   1, 2, 4, 7, -1, -2, -4, -7  2       15     1.231e-2
   1, 2, 4, 7, -1, -2, -4, -7  1       5      1.806e-2
   0, 2, 4, 7, -1, -2, -4, -7  1       15     1.729e-2
   1, 2, 3, 7, -1, -2, -3, -7  1       15     1.709e-2
   1, 2, 4, 6, -1, -2, -4, -6  1       15     1.719e-2
   1, 2, 5, 7, -1, -2, -5, -7  1       15     1.726e-2
   1, 3, 4, 7, -1, -3, -4, -7  1       15     1.750e-2
   1, 3, 5, 7, -1, -3, -5, -7  1       15     1.700e-2
   2, 3, 5, 7, -2, -3, -5, -7  1       15     1.706e-2
   ==========================  ======  =====  ============

The offset matters most, and offsets 0 and 2 both lose more than 15% against
offset 1. The limit matters little, because a c2v is the smallest of 35 v2c
magnitudes (row weight 36), so clamping the large ones seldom changes it. The
table of equal entries ignores the soft planes and decodes as a hard read does.

5. Results
==========

The threshold is the RBER at which the FER reaches 1e-2, interpolated between
the two bracketing points linearly in RBER and logarithmically in FER (linearly
in FER when the lower point has no failure). Table 5 gives the settings of
make fer.

.. table:: Table 5. Settings of make fer

   ===============  ==========================================
   Setting          Value
   ===============  ==========================================
   Code             r889
   Sense mode       SOFT3
   RBER             1.6e-2 to 2.05e-2, ten points
   Frames           2,000 a point, seed 1
   Iteration cap    20 in both decoders
   Stall stop       Off (STALL_PASSES = 0)
   ===============  ==========================================

Table 6 gives the FER of both decoders at every point, as measured by make fer.
Failed frames are given in parentheses, and the passes are the mean final pass
index.

.. table:: Table 6. SOFT3 FER on r889 (make fer)

   ========  ==================  ============  ==================  ==================
   RBER      Model FER           Model passes  Sum-product FER     Sum-product passes
   ========  ==================  ============  ==================  ==================
   1.60e-2   0                   8.28          0                   6.60
   1.65e-2   0                   9.01          0                   7.04
   1.70e-2   0                   9.91          0                   7.55
   1.75e-2   1.0e-3 (2)          11.06         0                   8.14
   1.80e-2   1.35e-2 (27)        12.55         0                   8.81
   1.85e-2   7.50e-2 (150)       14.45         0                   9.64
   1.90e-2   2.49e-1 (498)       16.58         3.0e-3 (6)          10.70
   1.95e-2   5.32e-1 (1,063)     18.40         1.50e-2 (30)        12.07
   2.00e-2   7.99e-1 (1,597)     19.46         7.05e-2 (141)       13.80
   2.05e-2   9.34e-1 (1,868)     19.87         1.95e-1 (389)       15.82
   ========  ==================  ============  ==================  ==================

Table 7 gives the thresholds from the same run. The target requires the model's
threshold to lie within 8% of the sum-product decoder's at equal iteration cap.

.. table:: Table 7. Thresholds (make fer)

   =====================  ==================
   Figure                 Value
   =====================  ==================
   Model                  1.794e-2
   Sum-product            1.937e-2
   Ratio                  0.926
   Target                 Within 8%, met
   =====================  ==================

The model reaches FER 1e-2 at an RBER 7.4% below the sum-product decoder, so
the target is met with a margin of 0.6%. Neither decoder miscorrected a frame
at any point, and the digests of all ten points matched.

The run of make fer took 1,533 s on a shared 8-core machine with four threads
for the model and four processes for the sum-product decoder. The model took
about 400 s of that and the sum-product decoder about 1,130 s.

6. Limits of the Runs
=====================

The team's sweep of SOFT3 over RBER 6e-3 to 1.2e-2 does not reach the
waterfall of this channel. The model corrects all 2,000 frames at each of its
five points (``./model/qld_ref fer --code r889.qct --sense soft3 --rber
6e-3:1.2e-2 --frames 2000``) and reports no threshold, so make fer sweeps 1.6e-2
to 2.05e-2 instead.

Only SOFT3 is compared with the sum-product decoder. SOFT1, SOFT2 and hard
reads, other codes, other seeds and other iteration caps were not compared, and
the stall stop is not used in any FER run.
