Szolnok-BF
==========

Szolnok-BF is a 128-channel ultrasound beamformer block. The interface
specification describes everything seen at the ports, in the registers and in
host memory. The design notes describe the units behind it.

.. toctree::
   :maxdepth: 1
   :caption: Specification

   interface
   delay_arithmetic
   compounding
   coefficients
   validation

.. toctree::
   :maxdepth: 1
   :caption: Design

   internals
   rxin
   slice
   iqd
   cfg
   dma_design
   implementation

.. toctree::
   :maxdepth: 1
   :caption: Verification

   verification
   design_review
