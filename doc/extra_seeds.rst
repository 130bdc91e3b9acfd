=================================
Spica-EP extra random test seeds
=================================

1 Runs
======

The four top-level random tests were run on extra seeds outside continuous
integration, on the plain Verilator builds of the testbench (assertions on,
no coverage). Each run used the arguments of its make target with only the
seed changed, and the simulator was started directly from its build as
below.

.. code-block:: sh

   SPK_MODEL_PATH=dv/model build/top/<build>/Vtb +test=<test> +seed=<seed> \
       +max_cycles=<limit> +verilator+rand+reset+2 +verilator+seed+<seed>

The tests and their settings are given in the table below.

==================  ======  ================  =========  =========================================
Test                Build   ``+test``         Limit      Extra arguments
==================  ======  ================  =========  =========================================
top-random          large   top-random        400,000
top-random-2        large   top-random-2      400,000
top-random-small    small   top-random-small  240,000
top-random-events   small   top-random-small  1,950,000  ``+random_kinds=`` with the six event
                                                         kinds of ``test-top-random-events``
==================  ======  ================  =========  =========================================

Both simulators were built from this release's RTL and testbench, and every
run in section 2 used this release's reference model, with the three model
changes given in sections 3 and 4.

2 Results
=========

The table below gives every run, with the cycle count printed at its end.
Row n holds seed 5000 + n, and seed 6000 + n for top-random-2. A run passes
when its result line shows no failed check.

====  ==================  ==================  ==================  ==================
n     top-random          top-random-2        top-random-small    top-random-events
====  ==================  ==================  ==================  ==================
01    73,620 pass         72,878 pass         59,384 pass         64,288 pass
02    73,610 pass         75,128 pass         58,061 pass         67,060 pass
03    75,012 pass         74,826 pass         57,572 pass         67,352 pass
04    73,256 pass         74,080 pass         58,329 pass         69,494 pass
05    74,074 pass         74,676 pass         61,741 pass         69,759 pass
06    74,654 pass         75,556 pass         55,929 pass         71,416 pass
07    73,857 pass         72,931 pass         58,020 pass         73,635 pass
08    74,482 pass         73,334 pass         58,049 pass         70,668 pass
09    73,289 pass         71,504 pass         60,432 pass         69,245 pass
10    72,774 pass         73,916 pass         57,603 pass         63,190 pass
11    71,668 pass         72,812 pass         62,378 pass         74,231 pass
12    73,442 pass         73,284 pass         55,765 pass         67,270 pass
13    74,665 pass         71,100 pass         57,238 pass         67,462 pass
14    74,159 pass         73,514 pass         57,322 pass         67,741 pass
15    73,932 pass         73,183 pass         56,512 pass         73,409 pass
16    72,704 pass         72,046 pass         58,127 pass         67,208 pass
17    75,838 pass         71,528 pass         61,030 pass         72,096 pass
18    75,630 pass         74,449 pass         60,441 pass         73,638 pass
19    69,517 pass         71,530 pass         57,088 pass         70,571 pass
20    75,302 pass         73,145 pass         55,016 pass         68,638 pass
====  ==================  ==================  ==================  ==================

3 Seed 5001 of top-random-events
================================

In an earlier run of this seed, two MWrs of function 11 left at ``m_tx`` in
cycles 24,941 and 24,947 and the model did not expect them. The testbench
had queued a posted write with a wrong counter on stream 3, the stream of
function 11, at cycle 24,863, and the accelerator's 8-beat DMA write that
gave the two MWrs was offered on ``s_dma`` in the same cycle. The model
applies the outcome of a received TLP, here the stream failure and ERROR of
every function on stream 3, when the TLP is queued, so it refused the DMA
write. The failing TLP's last beat was accepted at ``s_rx`` only at cycle
25,101, after both MWrs had left.

The specification's fence and stream rules decide the case (section 6.5 for
the stream failure and section 6.3 for the fence). The stream fails, and its
functions go to ERROR and are fenced, only when the block checks the failing
TLP. Until then a new DMA request of the function is accepted and its TLPs
leave as usual. The design was right and the model was wrong. The model now
keeps the TLPs of a DMA request taken while such a fence is still settling,
and lets them leave or not.

4 Seeds 5007, 5011 and 5015 of top-random-events
================================================

The first runs of these seeds failed on the model's matching of transmitted
requests to the DMA requests that gave them. In seeds 5007 and 5011 an MWr
was matched to an earlier write of the same function and address that a
fence had made optional, and that the design had dropped, so its data
differed and the later write was then reported as passed by an MRd. In seed
5015 an MRd was matched to an earlier read of the same address taken while a
fence was settling, which never left, so its length differed and the R
beats of the later read were reported before their MRd. The model now
matches an MWr to the write whose next TLP has its address and data, and an
MRd to the read with its address and length, a required request ahead of an
optional one. All three seeds pass with these changes, and no run showed a
fault of the design.

5 Random test of the whole block
================================

The random test of the whole block was run on 20 extra seeds of each build
in the way given in section 1: seed 7000 + n of top-random-block in the
large build with a limit of 8,000,000 cycles, and seed 8000 + n of
top-random-block-small in the small build with a limit of 4,000,000. Both
simulators were built from this release's RTL and testbench, and every run
used this release's model with the two changes of section 5.2.

The table below gives every run, with the cycle count printed at its end.

====  ==================  ======================
n     top-random-block    top-random-block-small
====  ==================  ======================
01    169,776 pass        139,793 pass
02    170,729 pass        137,402 pass
03    165,947 pass        132,478 pass
04    167,412 pass        139,912 pass
05    165,039 pass        133,625 pass
06    166,904 pass        135,606 pass
07    169,215 fail        144,503 pass
08    170,341 fail        134,995 pass
09    171,825 fail        132,684 pass
10    169,874 pass        139,520 pass
11    170,185 pass        138,563 pass
12    174,508 pass        144,208 pass
13    169,261 pass        135,972 fail
14    170,106 pass        133,924 pass
15    166,393 fail        140,094 pass
16    178,196 pass        135,263 pass
17    172,814 pass        143,147 pass
18    174,103 fail        145,119 pass
19    167,251 pass        136,286 pass
20    169,604 pass        138,902 pass
====  ==================  ======================

5.1 Failing seeds
-----------------

Seeds 7007, 7008, 7009, 7015 and 7018 of the large build and seed 8013 of
the small build each fail one check, on a fault of the design. In each of
them a stream failed on a tag failure or a counter mismatch, and a
``link_reset`` came later in the same epoch. At the end of the epoch
STREAM_STATUS of that stream still shows Failed and its cause, where the
model expects zero. In seed 7009 the failing TLP's last beat was taken at
cycle 16,112, ``link_reset`` rose at cycle 16,575, and STREAM_STATUS[12] read
0x00000006 at cycle 16,966. In seed 8013 the cycles were 11,143, 11,273 and
11,505, and STREAM_STATUS[1] read 0x00000006. The other four read 0x00000006
or 0x0000000A.

The specification's ``link_reset`` section (11.2) tears every stream down as
by STREAM_OFF, and STREAM_OFF leaves the stream inactive and not failed
(section 6.4), so the register must read zero. The seeds are left failing.
The six fixed seeds of the test's make targets do not reach this case.

5.2 Model changes
-----------------

Two faults of the model were found on the first runs of these seeds, and
both were fixed before the runs in the table.

- In seeds 8002, 8003 and 8005 of the small build, a locked-field write, an
  Initiate FLR of a locked function or a TLP with a bad tag was still queued
  for ``s_rx`` when ``link_reset`` rose, so the block never saw it. The
  model had applied its outcome when it was queued and expected ERROR cause
  1, 2 or 3 and a stream failure, where the block showed cause 4. A TLP whose
  last beat has not been taken when ``link_reset`` rises is discarded
  unchecked (section 11.2), so the model now takes back the ERROR entries
  and the stream failure of such a TLP.
- In seed 7010 of the large build, a read failed on a poisoned completion
  and then got a CA completion whose byte count and lower address agreed
  with the bytes still expected. The block retired the tag once the read's
  R beats had left and reused it 69 cycles after the CA was queued, while
  the model still held the tag. An error status ends the read and no
  completion follows it (sections 8.2 and 12.4), so the model now ends a
  failed read on such a completion.
