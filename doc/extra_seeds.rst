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

5 Seeds 7001 to 7100 with every event kind
==========================================

5.1 Runs
--------

The random test draws one event in each epoch after the first, from the
kinds named by ``+random_kinds=``. These runs named all ten kinds at once,
which no earlier run had done, with the argument below.

.. code-block:: text

   +random_kinds=tag_failure,counter_mismatch,locked_write,flr_locked,flr_unlocked,link_reset,mmio_slverr,ur_completion,ca_completion,rst

Seeds 7001 to 7100 were run on each of top-random and top-random-2 in the
large build and top-random-small in the small build, with a limit of
1,950,000 cycles and otherwise the arguments of section 1. The simulators
and the reference model were those of this release, unchanged.

Note that top-random and top-random-2 are the same test and differ only in
the seed of their make targets. At one seed the two runs gave the same
output, line for line apart from wall time, for all 100 seeds.

5.2 Results
-----------

The table below gives every run, with the cycle count printed at its end.
Row n holds seed 7000 + n. Every run ended by itself with no failed check.

=====  ==================  ==================  ==================
n      top-random          top-random-2        top-random-small
=====  ==================  ==================  ==================
001    90,744 pass         90,744 pass         66,148 pass
002    92,815 pass         92,815 pass         65,686 pass
003    93,438 pass         93,438 pass         67,527 pass
004    94,425 pass         94,425 pass         61,851 pass
005    76,565 pass         76,565 pass         70,171 pass
006    91,034 pass         91,034 pass         67,658 pass
007    90,537 pass         90,537 pass         74,195 pass
008    90,968 pass         90,968 pass         69,273 pass
009    90,604 pass         90,604 pass         64,967 pass
010    91,380 pass         91,380 pass         73,743 pass
011    92,470 pass         92,470 pass         65,790 pass
012    90,353 pass         90,353 pass         70,045 pass
013    86,967 pass         86,967 pass         68,668 pass
014    89,199 pass         89,199 pass         70,468 pass
015    88,133 pass         88,133 pass         66,288 pass
016    89,250 pass         89,250 pass         71,202 pass
017    90,206 pass         90,206 pass         67,496 pass
018    92,027 pass         92,027 pass         68,977 pass
019    93,857 pass         93,857 pass         74,955 pass
020    76,764 pass         76,764 pass         70,343 pass
021    88,051 pass         88,051 pass         63,953 pass
022    91,594 pass         91,594 pass         66,782 pass
023    93,322 pass         93,322 pass         68,793 pass
024    79,889 pass         79,889 pass         69,753 pass
025    89,010 pass         89,010 pass         70,382 pass
026    87,685 pass         87,685 pass         69,857 pass
027    94,193 pass         94,193 pass         64,765 pass
028    90,403 pass         90,403 pass         69,535 pass
029    86,086 pass         86,086 pass         64,003 pass
030    87,289 pass         87,289 pass         64,554 pass
031    91,739 pass         91,739 pass         74,556 pass
032    91,877 pass         91,877 pass         64,637 pass
033    88,240 pass         88,240 pass         70,536 pass
034    87,588 pass         87,588 pass         67,565 pass
035    73,640 pass         73,640 pass         75,427 pass
036    90,374 pass         90,374 pass         66,149 pass
037    90,231 pass         90,231 pass         71,132 pass
038    89,211 pass         89,211 pass         68,200 pass
039    87,618 pass         87,618 pass         68,106 pass
040    91,701 pass         91,701 pass         67,794 pass
041    87,655 pass         87,655 pass         67,950 pass
042    90,463 pass         90,463 pass         70,944 pass
043    93,438 pass         93,438 pass         71,552 pass
044    91,520 pass         91,520 pass         65,635 pass
045    88,382 pass         88,382 pass         71,374 pass
046    92,239 pass         92,239 pass         70,907 pass
047    80,964 pass         80,964 pass         70,541 pass
048    91,410 pass         91,410 pass         71,266 pass
049    94,179 pass         94,179 pass         65,766 pass
050    88,568 pass         88,568 pass         64,266 pass
051    90,659 pass         90,659 pass         63,493 pass
052    90,461 pass         90,461 pass         69,176 pass
053    89,726 pass         89,726 pass         73,502 pass
054    90,216 pass         90,216 pass         68,836 pass
055    86,776 pass         86,776 pass         71,542 pass
056    90,506 pass         90,506 pass         70,492 pass
057    90,620 pass         90,620 pass         68,692 pass
058    87,562 pass         87,562 pass         61,836 pass
059    89,363 pass         89,363 pass         71,868 pass
060    76,323 pass         76,323 pass         72,361 pass
061    88,235 pass         88,235 pass         64,038 pass
062    89,755 pass         89,755 pass         65,856 pass
063    92,752 pass         92,752 pass         68,760 pass
064    87,694 pass         87,694 pass         72,860 pass
065    86,136 pass         86,136 pass         66,738 pass
066    89,637 pass         89,637 pass         67,210 pass
067    88,554 pass         88,554 pass         66,174 pass
068    89,491 pass         89,491 pass         71,389 pass
069    89,501 pass         89,501 pass         65,993 pass
070    77,192 pass         77,192 pass         68,592 pass
071    92,283 pass         92,283 pass         66,142 pass
072    91,873 pass         91,873 pass         68,715 pass
073    93,278 pass         93,278 pass         66,075 pass
074    89,749 pass         89,749 pass         70,718 pass
075    87,790 pass         87,790 pass         67,167 pass
076    91,237 pass         91,237 pass         69,326 pass
077    77,764 pass         77,764 pass         64,889 pass
078    76,562 pass         76,562 pass         69,086 pass
079    91,942 pass         91,942 pass         67,390 pass
080    64,342 pass         64,342 pass         67,798 pass
081    89,381 pass         89,381 pass         68,748 pass
082    85,701 pass         85,701 pass         64,811 pass
083    95,107 pass         95,107 pass         67,394 pass
084    90,871 pass         90,871 pass         67,929 pass
085    89,744 pass         89,744 pass         69,838 pass
086    91,655 pass         91,655 pass         68,630 pass
087    88,192 pass         88,192 pass         69,753 pass
088    75,738 pass         75,738 pass         69,599 pass
089    81,172 pass         81,172 pass         65,559 pass
090    92,594 pass         92,594 pass         69,458 pass
091    87,005 pass         87,005 pass         66,003 pass
092    88,784 pass         88,784 pass         73,113 pass
093    92,420 pass         92,420 pass         73,528 pass
094    89,859 pass         89,859 pass         70,288 pass
095    88,799 pass         88,799 pass         62,646 pass
096    78,029 pass         78,029 pass         68,186 pass
097    77,271 pass         77,271 pass         63,907 pass
098    94,231 pass         94,231 pass         67,289 pass
099    90,938 pass         90,938 pass         65,898 pass
100    94,210 pass         94,210 pass         66,620 pass
=====  ==================  ==================  ==================

The events drawn over the 100 seeds of each build are counted below, with
the number of runs that drew each kind at least once. A draw of
``ur_completion`` or ``ca_completion`` is counted also when no read was
waiting for a completion, and then sends nothing. The other kinds are counted
only when they found a function to act on. ``link_reset`` and ``rst`` are
drawn at most once per run.

====================  ==============  ==============  ==================  ==================
Kind                  top-random      top-random      top-random-small    top-random-small
                      events          runs            events              runs
====================  ==============  ==============  ==================  ==================
``tag_failure``       268             94              323                 96
``counter_mismatch``    287             98              333                 96
``locked_write``      229             95              371                 100
``flr_locked``        260             98              332                 97
``flr_unlocked``      257             94              402                 99
``link_reset``        92              92              94                  94
``mmio_slverr``       254             95              341                 93
``ur_completion``     299             97              387                 99
``ca_completion``     286             94              337                 99
``rst``               93              93              100                 100
====================  ==============  ==============  ==================  ==================

All ten kinds were drawn in the same run in 57 runs of top-random and 76
runs of top-random-small. Cycle counts ranged from 64,342 to 95,107 in the
large build and from 61,836 to 75,427 in the small build.

5.3 Model and design
--------------------

No run failed, so no fault of the model or of the design was found and the
model was not changed. The random test checks the outcome of these events
at ``m_tx``, ``s_dma``, ``m_mmio``, IF_STATUS, STREAM_STATUS and IRQ_STATUS.
It reads neither the Status register nor the AER capability, and the
functions do not enable error messages, so the error logging that
``mmio_slverr``, ``ur_completion`` and ``ca_completion`` cause is predicted by
the model but not compared in these runs.

6 Seeds 7001 to 7010 with the stricter model
============================================

After the model drew Relaxed Ordering and ID-based Ordering for each host
completion and began to check the transmit and MSI-X parts of quiescence
and the transmit keys at ``link_reset``, top-random and top-random-small
were run on ten more seeds, with the limits of section 1. Both simulators
were built from this release's RTL and the testbench that adds
top-quiesce-tx. The table below gives the cycle count printed at the end of
each run. Every run passes, and none showed a fault of the design.

====  ==================  ==================
Seed  top-random          top-random-small
====  ==================  ==================
7001  73,643 pass         57,175 pass
7002  73,515 pass         58,317 pass
7003  72,059 pass         56,163 pass
7004  72,549 pass         58,315 pass
7005  72,776 pass         57,350 pass
7006  72,550 pass         60,507 pass
7007  71,825 pass         57,032 pass
7008  72,901 pass         57,046 pass
7009  73,024 pass         54,912 pass
7010  71,482 pass         57,533 pass
====  ==================  ==================

7 Random test of the whole block
================================

The random test of the whole block was run on 20 extra seeds of each build
in the way given in section 1: seed 7000 + n of top-random-block in the
large build with a limit of 8,000,000 cycles, and seed 8000 + n of
top-random-block-small in the small build with a limit of 4,000,000. Both
simulators were built from this release's RTL and testbench, and every run
used this release's model with the two changes of section 7.2.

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

7.1 Failing seeds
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
(section 6.4), so the register must read zero. The design now clears every
stream's failure and cause on ``link_reset``, and the six seeds pass (171,678,
168,289, 167,217, 165,629 and 164,997 cycles for 7007, 7008, 7009, 7015 and
7018, and 140,169 for 8013). Seeds 7009 and 8013 run in ``make test`` as
test-top-random-block-4 and test-top-random-block-small-4.

7.2 Model changes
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

8 Error-log checks with every event kind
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

Of the 100 runs, 95 passed. The five that failed (seeds 7509, 7605, 7215,
7309 and 7315) failed on one case, given in section 9, which is fixed, and
they now pass. The five targets themselves pass on their own seeds.

9 IDE_CHECK of a VF that no longer exists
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

Section 8.5 of the interface specification now states that a VF that does
not exist (VF Enable clear, or its number above NumVFs) is no known function.
The error unit decodes each AER event against VF Enable and NumVFs before
its event register and logs the event in the PF when its VF does not exist,
so the fix holds for every unit that reports errors. The unit test of the
MSI-X and error unit checks an error of a VF above NumVFs and one of a VF
while VF Enable is clear. The five seeds pass with the event kinds of
section 8, under a limit of 750,000 cycles in the large build and 1,950,000
in the small one, with the cycle counts given in the table below.

=====  ==================  =======  =========  ======
Seed   Test                Build    Cycles     Result
=====  ==================  =======  =========  ======
7509   top-random          large    196,147    pass
7605   top-random-2        large    196,099    pass
7215   top-random-small    small    103,157    pass
7309   top-random-small    small    103,246    pass
7315   top-random-small    small    104,468    pass
=====  ==================  =======  =========  ======

10 Scrub request without orphaned read tags
===========================================

10.1 Runs
---------

Once ``scrub_req`` rose as soon as the fence is up, the purge is done and no
AXI transaction of the function is open (section 6.3), without waiting for
the orphaned read tags of the function, the random test of the whole block
was run on 24 more seeds. Row n holds seed 7020 + n of top-random-block in
the large build and seed 8020 + n of top-random-block-small in the small
build, with the arguments of section 1 and the limits of section 7. Both
simulators were built from the RTL and testbench of that change, and every
run used this release's model, unchanged.

The table below gives every run, with the cycle count printed at its end.

====  ==================  ======================
n     top-random-block    top-random-block-small
====  ==================  ======================
01    386,435 pass        212,726 fail
02    383,302 pass        212,162 pass
03    377,814 pass        210,867 pass
04    519,227 pass        212,286 pass
05    391,143 pass        210,812 pass
06    378,095 pass        215,616 fail
07    387,741 pass        215,570 pass
08    397,458 pass        216,736 pass
09                        209,067 pass
10                        212,585 pass
11                        210,523 pass
12                        217,009 pass
13                        350,589 pass
14                        216,466 pass
15                        213,942 pass
16                        217,094 pass
====  ==================  ======================

Of the 24 runs, 22 passed. No run failed an assertion, so ``a_scrub_rise``
and ``a_scrub_due`` held in every run, and IRQ_STATUS bit 5 matched the
model at the end of every epoch. Seeds 8021 and 8026 fail on two faults of
the model, given below, and neither comes from the scrub. The model is not
changed, so both seeds fail until it is.

10.2 Seed 8021
--------------

In epoch 4 a completion of function 6 with a bad tag on stream 0 was queued
at cycle 15,631, and its last beat was taken at ``s_rx`` at cycle 15,651.
The ``link_reset`` of the epoch rose at cycle 15,669, 18 cycles later. At
the end of the epoch IF_STATUS of functions 1, 6 and 11, the functions of
stream 0, read 0x0004400B (ERROR with cause 4) where the model expected
0x0003000B (ERROR with cause 3), and IRQ_STATUS bit 4 was clear where the
model expected it set.

A stream TLP gets its verdict up to 20 cycles after the receive stream
engine takes its last beat in the small build (section 12.1), and
``link_reset`` discards the verdicts not yet given (section 11.2). The stream
therefore never failed, and ``link_reset`` sent its functions to ERROR with
its own cause. The design was right and the model was wrong. The model
takes back the outcome of a TLP at ``link_reset`` only when its last beat
has not been taken, and must also leave free the stream failure and the
ERROR entries of a TLP whose verdict may still be pending.

10.3 Seed 8026
--------------

In epoch 61 a completion of function 11 with a bad tag on stream 0 was
queued at cycle 204,327, and its last beat was taken at cycle 204,353, so
stream 0 failed and function 11 went to ERROR. An MMIO read of function 11
was taken on AR at cycle 204,366, and the MMIO slave answered it with
DECERR on the last beat of its burst. The model logged
PCI_ERR_UNC_UNSUP for that read when its AR was taken. The log of function
11 was read back at the end of epoch 62 (cycle 210,279), once stream 0 was
up again, and showed 0x10008000 (IDE check and completer abort), where the
model expected 0x10100000 (IDE check and unsupported request) with
0x00018000 free.

MMIO read data that returns after the fence becomes a CA completion
(section 6.3), so a DECERR that arrives once the function is fenced sends
CA and logs PCI_ERR_UNC_COMP_ABORT, and no UR is sent (section 8.5). The
design was right and the model was wrong. The model must leave the UR of a
read error free, and allow the CA, when the function may be fenced before
the R beats return.
