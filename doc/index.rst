Danube-D2D link controller
==========================

Danube-D2D is a die-to-die link controller for 2D and 2.5D chiplet packages: AXI4 and
AXI4-Stream ports over a flit-based die-to-die adapter (CRC, go-back-N replay, credits) and a
logical PHY with sideband-driven training, lane repair and width degrade. It links only to another
copy of itself and makes no claim of conformance to any open standard.

.. toctree::
   :maxdepth: 2
   :caption: Specification

   architecture
   spec/parameters
   spec/clocks
   spec/ports
   spec/ports_afe
   spec/formats
   spec/protocol
   spec/adapter
   spec/logphy
   spec/ltsm
   spec/sideband
   spec/registers
   spec/errors
   spec/performance

.. toctree::
   :maxdepth: 1
   :caption: Microarchitecture

   units/common
   units/tx_bridge
   units/rx_bridge
   units/packer
   units/unpacker
   units/crc
   units/fec
   units/retry
   units/lsm
   units/phy_tx
   units/phy_rx
   units/ltsm
   units/sideband
   units/regs

.. toctree::
   :maxdepth: 1
   :caption: Integration and verification

   integration
   testplan
   flow
