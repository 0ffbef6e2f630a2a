Error table
===========

Every error the block detects, in one table: where and when it is detected, what the block does, the
counter it feeds (chapter "Register map", link counters), the interrupt cause it raises, and the
code it reports to the first-error capture (``FERR_CODE``; ``dnb_reg_pkg::err_code_e``). Every
report also raises ``IRQ_FIRST_ERROR`` when it is the one captured (the capture holds the first
report until software re-arms it). Reports of one cycle are captured by a fixed priority (adapter,
LTSM, logical PHY receive, sideband controller, TX bridge, RX bridge); every report not captured,
in the capture cycle or later, sets the sticky ``FERR_STATUS.MORE`` and adds one to
``FERR_MORE_COUNT`` (chapter "Register map", "First-error capture"). Reports are never dropped
where they meet: reports of one unit in one cycle, and the ``aclk`` reports that one crossing
word carries (``ERR_AXI_RULE``, ``ERR_MSG_RSVD``, ``ERR_LINKDOWN_SLVERR``, crossing X8), reach the
capture as one report with the others counted in it, so every error of the table with a code adds
one to ``FERR_MORE_COUNT`` unless it is the one captured (the counts saturate and never wrap).
Rule names in the table (TR9, PX2, ...) refer to the chapters "Die-to-die adapter" and "Protocol
layer".

Errors are never silent: each either has a counter or reaches the first-error capture, or both.
Duplicate flits dropped by the retry receiver (TR8) are normal go-back-N behaviour and are not
errors. A sequence gap reported just after a return to ACTIVE (the end of a retrain, an L1 or L2
exit; in F68 it may be a CRC error), with its nak (``CNT_NAK_TX``) and the partner's replay
(``CNT_NAK_RX``, ``CNT_REPLAY``), is expected on a clean channel: a die may return up to one
sideband message transit after its partner, or up to one ``TMR_RESEND_TIMEOUT`` when the final
training response to its own request was lost (it resends the request: chapter "Link training
state machine", H2), and takes no flit until then; the flits the partner sent meanwhile are
replayed (TR12). After such a lost response the partner's ``ERR_REPLAY_TIMEOUT`` is expected
beside the sequence gap.

.. list-table::
   :header-rows: 1
   :widths: 14 24 24 12 12 14

   * - Error
     - Detection
     - Action
     - Counter
     - Interrupt
     - First-error code
   * - CRC error
     - adapter RX: CRC of a received F256/F68 flit fails (RF1)
     - flit discarded; nak of the last good number if NORMAL (TR9); F68: resynchronisation (TG4)
     - ``CNT_CRC_ERR``
     - ``IRQ_CRC_THRESHOLD`` when ``CNT_CRC_ERR`` reaches ``CRC_ERR_THRESHOLD``
     - ``ERR_CRC``
   * - Framing error
     - logical PHY RX: valid-lane framing wrong for an RDI word (pl_frame_err)
     - every flit with a byte in that word is a flit error, as a CRC error; Raw: counted only
     - ``CNT_FRAMING_ERR``, ``CNT_CRC_ERR``
     - ``IRQ_CRC_THRESHOLD`` (as above)
     - ``ERR_FRAMING`` (PHY), ``ERR_CRC``
   * - Reserved flit type or F68 field command
     - adapter RX: good CRC, type 3 or F68 command 3
     - flit error, as a CRC error
     - ``CNT_CRC_ERR``
     - none
     - ``ERR_HDR_RSVD``
   * - Reserved F256 ack command
     - adapter RX: good CRC, ack command 3
     - ack field treated as NONE; flit otherwise processed
     - none
     - none
     - ``ERR_HDR_RSVD``
   * - Sequence gap
     - adapter RX: good payload flit with a number ahead of the expected one (TR8)
     - discarded; nak if NORMAL
     - ``CNT_NAK_TX`` (the nak)
     - none
     - ``ERR_SEQ_GAP``
   * - Invalid ack or nak
     - adapter TX: ack/nak naming a number neither outstanding nor the last acknowledged (TR3)
     - ignored
     - none
     - none
     - ``ERR_ACK_INVALID``
   * - Nak timeout
     - adapter RX: ``TMR_NAK`` expires in NAK_SENT
     - nak sent again; counts toward escalation (TR9)
     - ``CNT_NAK_TX``
     - none
     - ``ERR_NAK_TIMEOUT``
   * - Replay timeout
     - adapter TX: ``TMR_REPLAY`` expires with flits outstanding (TR7)
     - replay of everything outstanding
     - ``CNT_REPLAY``
     - none
     - ``ERR_REPLAY_TIMEOUT``
   * - Replay escalation
     - adapter TX/RX: consecutive replays or nak timeouts without progress reach
       ``TMR_ESCALATION_LIMIT``; none counts after a return to ACTIVE until the first good flit
       from the partner (TR7, escalation hold)
     - LSM to RETRAIN, LM_RETRAIN_REQ sent; replay resumes after the retrain
     - ``CNT_ESCALATION``, ``CNT_RETRAIN``
     - ``IRQ_REPLAY_ESCALATION``, ``IRQ_RETRAIN``
     - ``ERR_ESCALATION``
   * - Escalation failing
     - adapter: a second escalation with no progress since the first
     - LSM to LINKERROR: link down (epoch ends)
     - ``CNT_ESCALATION``
     - ``IRQ_LINK_DOWN``
     - ``ERR_ESCALATION``
   * - Retrain failure
     - LTSM: RETRAIN ends in TRAINERROR (pl_state_sts = LINKERROR)
     - LSM to LINKERROR: link down
     - ``CNT_RETRAIN``
     - ``IRQ_TRAIN_ERROR``, ``IRQ_LINK_DOWN``
     - the LTSM's cause (``ERR_TRAIN_TIMEOUT`` .. ``ERR_MODULE_FAIL``)
   * - Train error
     - LTSM: a training substate fails or times out (chapter "Link training state machine")
     - TRAINERROR; LSM to LINKERROR; restart per LINK_EN
     - none
     - ``IRQ_TRAIN_ERROR``
     - ``ERR_TRAIN_TIMEOUT``, ``ERR_RESEND_EXHAUSTED``, ``ERR_CLOCK_REPAIR``, ``ERR_VALID_REPAIR``,
       ``ERR_REVERSAL``, ``ERR_LANE_REPAIR``, ``ERR_SPEED_DEGRADE``, ``ERR_CAP_MISMATCH``,
       ``ERR_MODULE_FAIL``
   * - PLL relock failure
     - LTSM: PLL not locked at the end of ``TMR_PLL_RELOCK``
     - as train error
     - none
     - ``IRQ_TRAIN_ERROR``
     - ``ERR_PLL_LOCK``
   * - Deskew overflow
     - logical PHY RX: skew beyond the deskew FIFO depth
     - as train error (training) or retrain (ACTIVE), chapter "Logical PHY"
     - none
     - ``IRQ_TRAIN_ERROR``
     - ``ERR_DESKEW``
   * - PHY lost while link up
     - adapter: pl_state_sts = RESET outside L2 exit (partner reset)
     - LSM to LINKERROR: link down
     - none
     - ``IRQ_LINK_DOWN``
     - the LTSM's cause
   * - Sideband CRC error
     - sideband controller: received packet with a bad CRC
     - packet dropped; the handshake's resend recovers
     - ``CNT_SB_CRC_DROP``
     - none
     - ``ERR_SB_CRC``
   * - Stale sideband message
     - sideband queues / LTSM: training message of an earlier attempt; LSM: LINKMGMT message its
       phase can never expect (adapter, "Sideband message acceptance")
     - popped and discarded, never acted on
     - ``CNT_SB_STALE``
     - none
     - ``ERR_SB_STALE``
   * - Sideband queue overflow
     - sideband controller: received packet for a full class queue
     - packet dropped
     - none
     - none
     - ``ERR_SB_OVERFLOW``
   * - Unknown sideband message
     - sideband controller: unknown message code
     - discarded
     - none
     - none
     - ``ERR_SB_UNKNOWN``
   * - Remote access timeout
     - sideband controller: no completion within ``TMR_REMOTE_TIMEOUT``
     - ``MBOX_STATUS.ERROR``, ``ERR_CODE`` timeout
     - none
     - ``IRQ_REMOTE_ERROR``
     - ``ERR_REMOTE_TIMEOUT``
   * - Remote access error
     - sideband controller: the partner answered the mailbox access with an error
     - ``MBOX_STATUS.ERROR``, ``ERR_CODE`` remote error
     - none
     - ``IRQ_REMOTE_ERROR``
     - ``ERR_REMOTE_ERROR``
   * - Remote access refused
     - sideband controller (responder): the partner's remote access breaks the access rules
       (mailbox range, or a ``PSLVERR`` rule of the register block)
     - error completion to the partner
     - none
     - none
     - ``ERR_REMOTE_REJECT``
   * - Parameter exchange timeout
     - LSM: no LM_PARAM_RSP / LM_ACTIVE_RSP within ``TMR_LSM_TIMEOUT`` or resends exhausted
     - LINKERROR
     - none
     - ``IRQ_LINK_DOWN``
     - ``ERR_PARAM_TIMEOUT``
   * - No common flit format
     - LSM: empty common format set, or the partner's selection differs (PX2, PX3)
     - LINKERROR
     - none
     - ``IRQ_LINK_DOWN``
     - ``ERR_NO_COMMON_FORMAT``
   * - PM or wake timeout
     - LSM: PM drain, PM response, or the answer to this die's ``LM_WAKE_REQ``, not done within
       ``TMR_LSM_TIMEOUT`` (the training of an L1 or L2 exit is timed by the LTSM)
     - PM entry abandoned (back to ACTIVE); wake timeout: LINKERROR
     - none
     - ``IRQ_LINK_DOWN`` (wake only)
     - ``ERR_PM_TIMEOUT``
   * - Partner link error
     - LSM: LM_LINKERROR received
     - LINKERROR
     - none
     - ``IRQ_LINK_DOWN``
     - ``ERR_PARTNER_LINKERROR``
   * - Software link error
     - LSM: ``LINK_CMD.LINK_ERROR`` written
     - LINKERROR, LM_LINKERROR sent
     - none
     - ``IRQ_LINK_DOWN``
     - ``ERR_SW_LINKERROR``
   * - Unsupported protocol ID
     - unpacker: delivered flit with protocol ID 1..3
     - flit dropped whole; parsing restarts at the next flit
     - ``CNT_ID_DROP``
     - none
     - ``ERR_PROTO_ID``
   * - Foreign stack ID
     - unpacker: delivered flit whose stack ID is not ``LINK_CFG.LOCAL_STACK_ID``
     - flit dropped whole; parsing restarts at the next flit
     - ``CNT_ID_DROP``
     - none
     - ``ERR_STACK_ID``
   * - Reserved message type
     - unpacker: header unit of type 8..15
     - rest of the flit discarded; parsing restarts at unit 0 of the next flit
     - ``CNT_MSG_ERR``
     - none
     - ``ERR_MSG_RSVD``
   * - Response for a tag not outstanding
     - RX bridge: B or R naming a tag not outstanding in the current epoch, an R beat beyond ARLEN +
       1, or RLAST disagreeing with the count
     - message dropped (RLAST: the count wins)
     - ``CNT_MSG_ERR``
     - none
     - ``ERR_MSG_RSVD``
   * - Messages while widths mismatch
     - RX bridge: any message received while width_mismatch = 1
     - dropped
     - ``CNT_MSG_ERR``
     - none
     - ``ERR_MSG_RSVD``
   * - Credit saturation (Raw)
     - TX bridge: a credit return would take an available counter above its pool, or a consume below
       0
     - counter clipped at the pool or at 0; traffic continues
     - ``CNT_CREDIT_ERR``
     - none
     - ``ERR_CREDIT_OVERFLOW``, ``ERR_CREDIT_UNDERFLOW``
   * - Ingress overflow (Raw)
     - RX bridge: message for a full ingress buffer (partner sent without credit)
     - message dropped
     - ``CNT_CREDIT_ERR``
     - none
     - ``ERR_CREDIT_OVERFLOW`` (context: pool)
   * - Protocol width mismatch
     - LSM at link up: partner axi_data_w differs (PX4); the RX bridge reports it too (protocol
       source, so the capture takes the LSM's report and the other sets ``MORE``)
     - link stays up; every AXI request answered SLVERR locally; stream transfers discarded; no
       message sent
     - ``CNT_STREAM_DROP`` (discarded stream transfers)
     - ``IRQ_WIDTH_MISMATCH``
     - ``ERR_WIDTH_MISMATCH``
   * - Link down with outstanding requests
     - RX bridge (aclk): epoch change with tags outstanding
     - each outstanding request answered once with SLVERR in per-ID order (reads: all beats, RLAST);
       manager completes started bursts with zero strobes and discards old responses; credits and
       queues reset
     - ``CNT_LINKDOWN_SLVERR`` (one per request)
     - ``IRQ_LINK_DOWN``
     - ``ERR_LINKDOWN_SLVERR`` (context: number failed)
   * - Requests while the link is down
     - TX bridge (aclk): AW or AR accepted while the link is not usable
     - answered SLVERR locally (writes after their W beats)
     - ``CNT_LINKDOWN_SLVERR``
     - none
     - none
   * - AXI rule error
     - TX bridge (aclk): AW/AR breaks a rule of "AXI rule checks" (reserved burst, WRAP length or
       alignment, FIXED/WRAP length, size above the bus, INCR across 4 KB)
     - answered SLVERR locally, not forwarded
     - ``CNT_AXI_RULE_ERR``
     - none
     - ``ERR_AXI_RULE`` (context: rule 1..5, write bit, AXI ID)
   * - WLAST mismatch
     - TX bridge (aclk): WLAST disagrees with AWLEN
     - burst framed by AWLEN; no error response
     - ``CNT_AXI_RULE_ERR``
     - none
     - ``ERR_AXI_RULE`` (rule 0)

Error handling principles
-------------------------

* Flit errors (CRC, framing, reserved header values, sequence gaps) are corrected by the retry
  protocol in F256 and F68 and cost throughput only; persistent ones escalate to a retrain and then
  to link down.
* In Raw format nothing on the mainband is detected except framing errors, reserved message types
  and credit inconsistencies; data errors reach the AXI and stream ports unseen.
* Link down is the only event that answers AXI requests with an error; every request still gets
  exactly one response, and same-ID order holds (chapter "Protocol layer", "Link loss and epochs").
* Sideband errors are recovered by resends and timeouts of the handshakes that use the sideband.
