Soft decoder accuracy
=====================

The requirement is that at each of three raw bit error rates near the soft
decoder's waterfall, the fixed-point soft decoder's frame-error count over
2,000 frames is at most 1.5 times that of a NumPy floating-point normalized
min-sum model on the same frames. The frames come from the testbench's NAND
die model, and both decoders see the same soft reads through their own LLRs.

Frames
------

Every frame is a codeword of the enterprise profile ``ent_z256`` (12 x 152
block columns, Z = 256, ``kb`` = 140, 580 circulants) read with seven strobes
from the NAND die model of the testbench (``ks_nand_vt_pkg``). The frame dump
program ``tb_frame_dump`` writes each codeword alone on the lower page (page 0)
of a TLC wordline of die 0, frame k on wordline k, and reads it with
``soft_indices`` at the centred read levels with a strobe spacing of 4 DAC
steps. Page 0 has two read levels, and the soft index of a bit is the number
of strobes that read one. The die model sets the cell noise so that a centred
hard read of a fresh page sees the requested raw BER (``set_die_ber``). Frame
k uses codeword k mod 64 of ``ent_z256.cw``.

Each raw BER has its own calibration run of 50 frames on a separate seed. It
counts the soft indices of the written zeros and ones, and ``llr_table.py``
turns the counts into the channel LLRs that both decoders use.

.. list-table:: Seeds
   :header-rows: 1

   * - Run
     - Seed
   * - Calibration, every BER
     - 101
   * - Frames of the three chosen BERs
     - 201
   * - Frames of the FER curve
     - 301

LLR table
---------

The float LLR of soft index i is ln(P(i | 0) / P(i | 1)), estimated from the
calibration counts with half a count added to each cell. The fixed-point value
is round(c x L(i)) clipped to [-16, 15], with c = 15 / max ``|L(i)|``, so that the
most confident index uses the largest code. The innermost indices (3 and 4)
are then rounded up from about 1.6 to 2, which overstates their confidence by
about a quarter. At every BER of the curve the rule gives the same set.

.. list-table:: LLRs at a raw BER of 0.0150
   :header-rows: 1

   * - Soft index
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - Float LLR
     - 8.22
     - 4.31
     - 2.60
     - 0.89
     - -0.86
     - -2.63
     - -4.33
     - -8.13
   * - 5-bit value
     - 15
     - 8
     - 5
     - 2
     - -2
     - -5
     - -8
     - -15

Both decoders run with the reset value of ``SOFT_CTRL``: an iteration limit of
20 and a normalization factor of 12 / 16.

Float model
-----------

``float_model.py`` follows the soft decoder's schedule: block rows in load
order, each a layer, with the same normalization factor, iteration limit and
clean-iteration stop. Its messages, APP and channel LLRs are float64 and never
saturate. A frame is in error, in either decoder, when it does not converge or
when its payload differs from the encoded payload. With ``--fixed`` it runs
the integer model of ``gen_soft_cases.py`` instead, which follows the exact
rule of the specification and so predicts the RTL.

FER curve and chosen BERs
-------------------------

The float FER curve was taken before any fixed-point run, on 200 frames a
point (curve seeds, not the frames of the final runs).

.. list-table:: Float FER curve, 200 frames a point
   :header-rows: 1

   * - Raw BER
     - Frame errors
     - FER
   * - 0.0140
     - 2
     - 0.010
   * - 0.0145
     - 17
     - 0.085
   * - 0.0150
     - 45
     - 0.225
   * - 0.0155
     - 94
     - 0.470
   * - 0.0160
     - 157
     - 0.785

The waterfall lies between a raw BER of 0.014 and 0.016. The three BERs of the
requirement are 0.0145, 0.0150 and 0.0155, where the float FER is roughly 8%,
22% and 47%, so that 2,000 frames give enough errors at each for the ratio of
1.5 to be meaningful. They were chosen from this curve alone, before any
fixed-point run.

Results
-------

The RTL ran in the unit testbench's file mode, which also compares every
result and payload bit for bit with the reference model. No frame disagreed
with the reference. The integer model (``float_model.py --fixed``) ran on all
2,000 frames of every BER, and on every frame that the RTL also decoded it
gave the same verdict.

.. list-table:: Frame errors on the same frames
   :header-rows: 1

   * - Raw BER
     - Frames
     - Float errors
     - Fixed-point errors
     - Ratio
     - Verdict
   * - 0.0145
     - 2,000
     - 105
     - 335 (RTL and integer model)
     - 3.19
     - Fail
   * - 0.0150
     - 2,000
     - 431
     - 902 (integer model)
     - 2.09
     - Fail
   * - 0.0150
     - frames 0 to 1,333
     - 287
     - 600 (RTL and integer model)
     - 2.09
     - Fail
   * - 0.0155
     - 2,000
     - 1,052
     - 1,550 (integer model)
     - 1.47
     - Pass
   * - 0.0155
     - frames 0 to 666
     - 354
     - 520 (RTL and integer model)
     - 1.47
     - Pass

The RTL runs at 0.0150 and 0.0155 cover only the first 1,334 and 667 frames,
because a frame near the waterfall takes a few seconds of simulation and the
machine was shared. The integer model stands in for the rest on the strength
of the frame-for-frame agreement above, and the table marks which decoder
gave each count.

The fixed-point decoder misses the requirement at 0.0145 and 0.0150. The loss
lies in the fixed-point rule of the soft decoder (the rounding of the
normalization, the message and APP widths) together with the LLR table, and it
stands as a known issue until that rule changes.

Running it
----------

``dv/accuracy/run.sh BUILD_DIR`` (``make accuracy``) builds the frame dump
program and the unit testbench of the enterprise build, takes the float curve,
dumps 2,000 frames at each chosen BER, decodes them with the float model and
with the RTL (the unit testbench in file mode, in three simulator processes at
a time), and compares the counts with ``compare.py``, which fails when a ratio
is missed. You can change the frame count (``FRAMES``), the number of
simulator processes (``PROCS``), the curve size (``CURVE_FRAMES``) and the
chosen BERs (``ACC_BERS``) through the environment. ``ACC_STAGE`` runs one
part alone: ``curve``, ``float`` (frames and float model of the chosen BERs)
or ``rtl`` (RTL runs on those frames and the comparison).
``ACC_CHECK=+nocheck`` skips the bit-exact comparison of every RTL result with
the reference model, which otherwise runs alongside. A whole run takes
several hours of simulation, most of it in the RTL runs.
