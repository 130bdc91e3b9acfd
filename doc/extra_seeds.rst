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

5 Error-log checks with every event kind
=======================================

Once the random test checked IRQ_STATUS bit 5, DISCARD_COUNT and the AER
registers of every function, the five random targets ran on 20 extra seeds
each with ``+random_kinds=`` naming all ten event kinds
(tag_failure, counter_mismatch, locked_write, flr_locked, flr_unlocked,
link_reset, mmio_slverr, ur_completion, ca_completion and rst). The limits
were 750,000 cycles for the large build, 240,000 for top-random-small and
1,950,000 for the two event targets, which differ only in their seed ranges.
Row n holds seed 7500 + n of top-random, 7600 + n of top-random-2, 7200 + n
of top-random-small, 7300 + n of top-random-events and 7400 + n of
top-random-events-4004, with the cycle count printed at the end of each run
in the table below.

====  ==============  ==============  ==============  ==============  ==============
n     top-random      top-random-2    small           events          events-4004
====  ==============  ==============  ==============  ==============  ==============
01    195,742 pass    196,620 pass    100,834 pass    100,622 pass    109,439 pass
02    195,750 pass    195,450 pass    112,267 pass    104,471 pass    105,894 pass
03    196,382 pass    195,559 pass    100,806 pass    104,239 pass    109,333 pass
04    197,215 pass    196,219 pass    109,838 pass    95,527 pass     105,661 pass
05    196,801 pass    194,994 fail    108,546 pass    103,227 pass    107,607 pass
06    195,644 pass    188,750 pass    109,877 pass    103,550 pass    105,906 pass
07    194,809 pass    187,517 pass    103,125 pass    106,908 pass    98,744 pass
08    197,380 pass    198,541 pass    101,885 pass    107,410 pass    106,299 pass
09    197,512 fail    193,207 pass    105,063 pass    104,061 fail    107,341 pass
10    197,311 pass    194,826 pass    103,367 pass    108,330 pass    99,555 pass
11    197,077 pass    195,942 pass    106,391 pass    105,097 pass    106,149 pass
12    196,404 pass    198,233 pass    109,928 pass    102,035 pass    109,426 pass
13    195,467 pass    195,964 pass    105,335 pass    105,689 pass    104,880 pass
14    198,224 pass    194,158 pass    108,723 pass    105,503 pass    103,901 pass
15    206,133 pass    195,769 pass    102,397 fail    105,851 fail    102,537 pass
16    195,970 pass    195,917 pass    104,028 pass    106,841 pass    109,634 pass
17    197,898 pass    194,486 pass    103,863 pass    103,504 pass    109,604 pass
18    198,649 pass    196,044 pass    109,416 pass    103,665 pass    104,707 pass
19    196,441 pass    194,119 pass    106,254 pass    105,873 pass    100,234 pass
20    195,145 pass    202,597 pass    107,317 pass    104,494 pass    103,096 pass
====  ==============  ==============  ==============  ==============  ==============

Of the 100 runs, 95 pass. The five that fail (seeds 7509, 7605, 7215, 7309
and 7315) fail on one case, given in section 6. The five targets themselves
pass on their own seeds.

6 IDE_CHECK of a VF that no longer exists
=========================================

In seed 7215 of top-random-small, ``link_reset`` rose at cycle 34,949, one
cycle after an MRd of VF 14 (tag 0x0F, stream 2) left at ``m_tx``. The host
then sent the read's two CplDs on stream 2, which ``link_reset`` had made
inactive. VF Enable is clear after ``link_reset``, so VF 14 did not exist
when they arrived. The model logged PCI_ERR_UNC_IDE_CHECK for both in the
PF, with header 4A000020 000000E0 000E0F00, by section 8.5, which logs an
error in the PF when no function is known, and as its own test of a CplLk
that names a VF above NumVFs reads it. The design left the PF clear and
logged the error in VF 14, where it showed once the host had enabled the
VFs again. The other four seeds show the same case for VFs 1, 3, 59 and 62.
Section 8.5 does not name a VF that does not exist, so the specification
should state which log takes such an error. The check is kept as the model
has it.
