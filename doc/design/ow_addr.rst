.. ===========================================================================
.. ow_addr.rst : run-time address map
.. ===========================================================================

=====================
Owerri-MBIST ow_addr
=====================

1 Design
========

ow_addr applies the bit-select map of the interface specification (section
5.2) in two places: it encodes the physical address of each step into its
AXI address and decodes the AXI address of each returning read. The decoder
module is also instantiated by ow_share for the firewall. The modules are
listed in the table below.

============  ===============================================================
Module        Function
============  ===============================================================
ow_addr       Step buffer, return register
ow_addr_enc   Physical to AXI address, combinational
ow_addr_dec   AXI to physical address, combinational
============  ===============================================================

The ports are fixed by the top level and are listed in the table below.

=========  ===================  ==============================================
Port       Type                 Use
=========  ===================  ==============================================
clk        logic                320 MHz clock
rst_n      logic                BIST reset
cfg        ow_cfg_if.unit       ``map``
step_in    ow_step_if.sink      steps from the sequencer
step_out   ow_step_if.source    steps with ``addr`` filled, to issue
ret_in     ow_rret_if.sink      read returns from issue
ret_out    ow_rdec_if.source    decoded read returns, to compare
=========  ===================  ==============================================

2 Encoder
=========

AXI bit *j* is the OR of every physical bit whose select is *j*, so an AXI
bit that no select names is zero. With a map that passes the map check each
AXI bit has at most one source. The encoder sits in front of an ``ow_eb``
elastic buffer, so ``step_in.ready`` and ``step_out.valid`` come from flops,
the stage passes one step a cycle, and a step appears on ``step_out`` one
cycle after it is accepted.

3 Decoder
==========

Physical bit *i* is AXI bit ``sel[i]``, and a select above 39 gives zero.
Read returns pass through one register with no stall. ``ret_in.ready`` is tied
high, ``ret_out.valid`` is ``ret_in.valid`` one cycle later, and
``ret_out.ready`` is not used. Every field other than the address is passed
along unchanged. Only the valid flop is reset.

4 Verification
==============

The testbench ``dv/tb/ow_addr_tb.sv`` gives the map and every channel a flat
port. ``dv/tests/test_addr.py`` computes expected values with its own encoder
and decoder written from the interface specification section 5.2. The tests
are listed in the table below and run under ``make test``.

================  ===========================================================
Test              Scope
================  ===========================================================
reset_map         the reset map of the specification: 150 steps encoded under
                  backpressure, decoded returns
random_maps       the same for 8 random maps that pass the map check
reset_mid_stream  reset with steps buffered, a step and a return in the
                  first cycle after it
================  ===========================================================

The round trip feeds every encoded step address back as a read return and
checks that the decoded physical address equals the step's own and that the
other fields are unchanged.

The bound checker ``ow_addr_chk`` asserts persistency on both step channels.
Under a map with distinct selects it decodes every step address with its own
decoder and requires the step's physical address back, with every AXI bit
that no select names at zero. It requires each read return to come out one
cycle later, decoded under the map of its own cycle and with the other
fields unchanged, and compare never to stall a decoded return.
