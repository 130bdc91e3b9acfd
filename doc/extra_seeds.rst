=================================
Spica-EP extra random test seeds
=================================

1 Runs
======

The four top-level random tests were run on extra seeds outside continuous
integration, on the plain Verilator builds of the testbench (assertions on,
no coverage). Each run used the arguments of its make target with only the
seed changed, and the simulator was started directly from its build as
below, two runs at a time.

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

Every run used the reference model with the change given in section 3.
The large build's simulator was built from this release's RTL and testbench.
No small-build simulator of this release could be built in the time of the
run, so top-random-small and top-random-events ran no extra seeds. Their
seeds 5001 to 5006 and 5001 to 5005 ran once before on an earlier build of
this release, and all passed except seed 5001 of top-random-events.

2 Results
=========

The table below gives every run, with the cycle count printed at its end.
Row n holds seed 5000 + n, and seed 6000 + n for top-random-2. A run passes
when its result line shows no failed check.

====  ==================  ==================  ==================  ==================
n     top-random          top-random-2        top-random-small    top-random-events
====  ==================  ==================  ==================  ==================
01    73,620 pass         72,878 pass         not run             not run
02    73,610 pass         75,128 pass         not run             not run
03    75,012 pass         74,826 pass         not run             not run
04    73,256 pass         74,080 pass         not run             not run
05    74,074 pass         74,676 pass         not run             not run
06    74,654 pass         75,556 pass         not run             not run
07    73,857 pass         72,931 pass         not run             not run
08    74,482 pass         73,334 pass         not run             not run
09    73,289 pass         71,504 pass         not run             not run
10    72,774 pass         73,916 pass         not run             not run
11    71,668 pass         72,812 pass         not run             not run
12    73,442 pass         73,284 pass         not run             not run
13    74,665 pass         71,100 pass         not run             not run
14    74,159 pass         73,514 pass         not run             not run
15    73,932 pass         73,183 pass         not run             not run
16    72,704 pass         72,046 pass         not run             not run
17    75,838 pass         71,528 pass         not run             not run
18    75,630 pass         74,449 pass         not run             not run
19    69,517 pass         71,530 pass         not run             not run
20    75,302 pass         73,145 pass         not run             not run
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
and lets them leave or not. With that change the seed passes (70,728
cycles), on a small-build simulator built earlier from this release's
testbench, whose RTL revision was not recorded.
