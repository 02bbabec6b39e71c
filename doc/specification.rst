Specification
=============

Nooksack-BPL follows the reference chapter (IEEE 1901: Broadband over Power
Line Networks) wherever it gives a figure, and this specification fixes every
part the chapter leaves open. The product claims no interoperability with any
standard.

The bit-true reference model is written from these chapters alone. Where the
model and the RTL disagree, the chapter decides which one is fixed.

.. toctree::
   :maxdepth: 1

   interface
   spec/frame
   spec/coding
   spec/modulation
   spec/fft
   spec/symbol
   spec/demapper
   spec/decoder
   spec/receive
   spec/rx_back
   spec/access
   spec/host
   spec/chest
   spec/tonemap
   spec/top
   design_review
   verification
   formal
   physical
   known_issues
