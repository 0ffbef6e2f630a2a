Analog front-end ports
======================

This chapter lists the top-level ports of ``dnb_d2d_top`` toward the analog front end (AFE): the
mainband lane words of every module, the valid and track lanes, the word strobes, the forwarded
clock lock, the sideband words, rate, PLL and equalization controls, lane enables and the mainband
power state. The AFE, the PLLs and the channel are testbench models behind these ports (the
customer's requirements); their behaviour is given here only as far as the logical PHY and the LTSM
rely on it. How the ports are used is in chapters "Logical PHY", "Link training state machine" and
"Sideband controller".

Naming and packing
------------------

* Every port name starts with ``afe_``, lower case, with no direction suffix.
* Per-module and per-lane ports are flat vectors. With ``W = cfg.word_w``, ``P = cfg.lanes +
  cfg.spares``, ``NM = cfg.num_modules`` and ``SBW = cfg.sb_word_w``:

  - lane word of physical lane ``a`` of module ``m``: bits ``[(m*P + a)*W + W-1 : (m*P + a)*W]``;
  - per-module word (valid, track): bits ``[m*W + W-1 : m*W]``;
  - per-lane bit: bit ``m*P + a``; per-module field of width ``k``: bits ``[m*k + k-1 : m*k]``.

* Within a lane word, bit 0 is the first bit in time (chapter "Logical PHY").
* Clock of each port: ``lclk`` unless the table says otherwise. Outputs come from flops. Inputs
  marked *async* are synchronized inside the block by ``dnb_cdc_sync`` (chapter "Clocks, resets and
  crossings", X16) and must be glitch-free levels that stay stable for at least 3 ``lclk`` cycles.

Port table
----------

.. list-table::
   :header-rows: 1
   :widths: 22 6 22 8 42

   * - Port
     - Dir
     - Width
     - Clock
     - Meaning
   * - ``afe_tx_data``
     - out
     - ``NM * P * W``
     - lclk
     - transmit words of every data and spare lane; taken by the AFE in cycles with
       ``afe_tx_strobe = 1``
   * - ``afe_tx_valid``
     - out
     - ``NM * W``
     - lclk
     - transmit word of each module's valid lane
   * - ``afe_tx_track``
     - out
     - ``NM * W``
     - lclk
     - transmit word of each module's track lane
   * - ``afe_tx_strobe``
     - in
     - 1
     - lclk
     - transmit word strobe, common to all modules (one transmit PLL per die): every cycle at
       8 GT/s, every 2nd at 4 GT/s, every 4th at 2 GT/s while ``afe_pll_lock`` is 1; driven from
       a flop of the AFE
   * - ``afe_tx_lane_en``
     - out
     - ``NM * P``
     - lclk
     - driver enable per data and spare lane (0: lane driven low or off)
   * - ``afe_rx_data``
     - in
     - ``NM * P * W``
     - lclk
     - receive words of every data and spare lane, valid in cycles with ``afe_rx_strobe[m] = 1``
       of their module; the word boundary is arbitrary (the logical PHY aligns bits)
   * - ``afe_rx_valid``
     - in
     - ``NM * W``
     - lclk
     - receive word of each module's valid lane
   * - ``afe_rx_track``
     - in
     - ``NM * W``
     - lclk
     - receive word of each module's track lane
   * - ``afe_rx_strobe``
     - in
     - ``NM``
     - lclk
     - receive word strobe per module, from the forwarded clock, same spacing as the transmit
       strobe at the partner's rate; modules may strobe in different cycles of the period
   * - ``afe_rx_lane_en``
     - out
     - ``NM * P``
     - lclk
     - receiver enable per data and spare lane
   * - ``afe_rx_clk_lock``
     - in
     - ``NM``
     - async
     - forwarded clock of module ``m`` received and locked
   * - ``afe_sb_tx_data``
     - out
     - ``NM * SBW``
     - sbclk
     - sideband serializer word per module, one per ``sbclk`` cycle, byte 0 in the low bits
   * - ``afe_sb_rx_data``
     - in
     - ``NM * SBW``
     - sbclk
     - sideband deserializer word per module, one per ``sbclk`` cycle, arbitrary bit boundary
   * - ``afe_rate``
     - out
     - 2
     - lclk
     - rate select (``rate_e``: 0 GT2, 1 GT4, 2 GT8); changed only together with
       ``afe_pll_relock_req``, except by the lclk reset (``l_rst_n``), which returns it to
       ``RATE_GT2`` without a relock request: the front end must then return its PLL to 2 GT/s,
       with ``afe_pll_lock`` at 0 until it is locked there (MBINIT.CAL relocks only when
       ``afe_pll_lock`` is 0 or ``afe_rate`` is not ``RATE_GT2``)
   * - ``afe_pll_relock_req``
     - out
     - 1
     - lclk
     - one-cycle pulse: relock the transmit PLL at ``afe_rate``; the AFE drops ``afe_pll_lock``
       within ``PLL_LOCK_BLANK_CYCLES - 4`` cycles and raises it when locked
   * - ``afe_pll_lock``
     - in
     - 1
     - async
     - transmit PLL locked at ``afe_rate``
   * - ``afe_tx_eq_preset``
     - out
     - ``NM * 4``
     - lclk
     - transmit equalization preset per module (``EQ_PRESET_M<m>`` of the current rate;
       encodings are the AFE's)
   * - ``afe_rx_eq_preset``
     - out
     - ``NM * 4``
     - lclk
     - receive equalization preset per module
   * - ``afe_mb_power``
     - out
     - ``NM * 2``
     - lclk
     - mainband power state per module (``mb_power_e``: 0 OFF, 1 STANDBY, 2 ON); ON also runs the
       forwarded clock of the module's transmit direction

Widths in the shipped configurations:

.. list-table::
   :header-rows: 1

   * - Port
     - Baseband-DFE (``NM`` 2, ``P`` 68, ``W`` 16, ``SBW`` 8)
     - RF-control (``NM`` 1, ``P`` 18, ``W`` 16, ``SBW`` 8)
   * - ``afe_tx_data``, ``afe_rx_data``
     - 2,176
     - 288
   * - ``afe_tx_valid``, ``afe_tx_track``, ``afe_rx_valid``, ``afe_rx_track``
     - 32
     - 16
   * - ``afe_tx_lane_en``, ``afe_rx_lane_en``
     - 136
     - 18
   * - ``afe_rx_strobe``, ``afe_rx_clk_lock``
     - 2
     - 1
   * - ``afe_sb_tx_data``, ``afe_sb_rx_data``
     - 16
     - 8
   * - ``afe_tx_eq_preset``, ``afe_rx_eq_preset``
     - 8
     - 4
   * - ``afe_mb_power``
     - 4
     - 2
   * - ``afe_rx_phase_ofs``, ``afe_rx_vref_ofs``
     - 680
     - 90

Receiver margin offsets
-----------------------

For link-health monitoring (chapter "Logical PHY", "Margin engine") each data and spare lane's
receiver has two offset controls relative to its trained sampling point. They are ports of
``dnb_d2d_top`` and of both configuration wrappers (after ``afe_mb_power``), driven by the margin
engine from flops, with these names, widths and rules.

.. list-table::
   :header-rows: 1
   :widths: 22 6 22 8 42

   * - Port
     - Dir
     - Width
     - Clock
     - Meaning
   * - ``afe_rx_phase_ofs``
     - out
     - ``NM * P * 5``
     - lclk
     - sampling phase offset per lane, signed two's complement, in phase steps (``MARGIN_STEP_MAX``
       15 steps each way at most; a negative value moves the sampling point earlier, "left")
   * - ``afe_rx_vref_ofs``
     - out
     - ``NM * P * 5``
     - lclk
     - reference-voltage offset per lane, signed, in voltage steps (negative: "down")

* Lane ``a`` of module ``m`` uses bits ``[(m*P + a)*5 + 4 : (m*P + a)*5]``.
* Reset value 0 for every lane: the receiver samples at its trained point. The offsets are
  offsets, not absolute settings, so a retrain that moves the trained point needs no change here.
* After a change of either offset of a lane, the lane's received words are undefined for a settle
  time given by the front end (register ``MARGIN_SETTLE``, ``lclk`` cycles; reset value 64); the
  margin engine waits this long before it counts errors. The front end applies a change without
  glitching the other lanes.
* The offsets change only on the lane under margin, one lane at a time, and in this release only
  in mission mode on lanes that carry no data (spares, failed lanes and lanes outside the
  negotiated width), so traffic is never disturbed. ``afe_rx_lane_en`` then also enables the
  lanes that carry no data (chapter "Logical PHY", "Margin engine").

AFE behaviour the design relies on
----------------------------------

* Strobes are periodic after lock (period 1, 2 or 4 cycles by rate) and may stop or be irregular
  while a PLL or the forwarded clock relocks; the block ignores data then.
* Both dies' ``lclk`` are frequency-locked (common reference), so a receive strobe never gains or
  loses a word against the partner's transmit strobe while locked.
* Lane-to-lane skew (all lanes of all modules) stays within the deskew limit of chapter "Logical
  PHY" (``min(deskew_depth, 32) - 4`` words).
* The sideband words run whenever ``sbclk`` runs; the sideband has no enable.
