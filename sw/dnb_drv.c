/*
 * dnb_drv.c - small driver for the Danube-D2D die-to-die link controller.
 *
 * Register semantics are those of the specification chapter "Register map". Every wait is a
 * bounded poll; a poll that runs out returns DNB_ETIMEDOUT and leaves the block as it is.
 */
#include "dnb_drv.h"

static uint32_t rd(const struct dnb_dev *dev, uint32_t offset)
{
  return dnb_reg_read32(dev, offset);
}

static void wr(const struct dnb_dev *dev, uint32_t offset, uint32_t value)
{
  dnb_reg_write32(dev, offset, value);
}

int dnb_probe(const struct dnb_dev *dev, struct dnb_caps *caps)
{
  uint32_t v;
  uint32_t phy;
  uint32_t adapter;
  uint32_t protocol;
  uint32_t tags;
  uint32_t buffers;

  if (dev == 0 || caps == 0) {
    return DNB_EINVAL;
  }
  v = rd(dev, DNB_REG_VERSION);
  if (DNB_FIELD_GET(DNB_VERSION_BLOCK_ID, v) != DNB_BLOCK_ID) {
    return DNB_ENODEV;
  }
  phy = rd(dev, DNB_REG_CAP_PHY);
  adapter = rd(dev, DNB_REG_CAP_ADAPTER);
  protocol = rd(dev, DNB_REG_CAP_PROTOCOL);
  tags = rd(dev, DNB_REG_CAP_TAGS);
  buffers = rd(dev, DNB_REG_CAP_BUFFERS);
  caps->version = v;
  caps->modules = DNB_FIELD_GET(DNB_CAP_PHY_MODULES, phy);
  caps->lanes = DNB_FIELD_GET(DNB_CAP_PHY_LANES, phy);
  caps->spares = DNB_FIELD_GET(DNB_CAP_PHY_SPARES, phy);
  caps->max_rate = DNB_FIELD_GET(DNB_CAP_PHY_MAX_RATE, phy);
  caps->formats = DNB_FIELD_GET(DNB_CAP_ADAPTER_FORMATS, adapter);
  caps->fdi_bytes = DNB_FIELD_GET(DNB_CAP_ADAPTER_FDI_BYTES, adapter);
  caps->axi_data_w = DNB_FIELD_GET(DNB_CAP_PROTOCOL_AXI_DATA_W, protocol);
  caps->wr_tags = DNB_FIELD_GET(DNB_CAP_TAGS_WR_TAGS, tags);
  caps->rd_tags = DNB_FIELD_GET(DNB_CAP_TAGS_RD_TAGS, tags);
  caps->retry_flits = DNB_FIELD_GET(DNB_CAP_BUFFERS_RETRY_FLITS, buffers);
  return DNB_OK;
}

void dnb_default_timers(struct dnb_timers *t)
{
  if (t == 0) {
    return;
  }
  t->sbinit_timeout = DNB_TMR_SBINIT_TIMEOUT_RESET;
  t->mbinit_timeout = DNB_TMR_MBINIT_TIMEOUT_RESET;
  t->mbtrain_timeout = DNB_TMR_MBTRAIN_TIMEOUT_RESET;
  t->linkinit_timeout = DNB_TMR_LINKINIT_TIMEOUT_RESET;
  t->resend_timeout = DNB_TMR_RESEND_TIMEOUT_RESET;
  t->resend_limit = DNB_TMR_RESEND_LIMIT_RESET;
  t->pll_relock = DNB_TMR_PLL_RELOCK_RESET;
  t->compare_length = DNB_TMR_COMPARE_LENGTH_RESET;
  t->ack_interval = DNB_TMR_ACK_INTERVAL_RESET;
  t->nak = DNB_TMR_NAK_RESET;
  t->replay = DNB_TMR_REPLAY_RESET;
  t->escalation_limit = DNB_TMR_ESCALATION_LIMIT_RESET;
  t->lsm_timeout = DNB_TMR_LSM_TIMEOUT_RESET;
  t->credit_return = DNB_TMR_CREDIT_RETURN_RESET;
  t->credit_threshold = DNB_TMR_CREDIT_THRESHOLD_RESET;
  t->partial_flit = DNB_TMR_PARTIAL_FLIT_RESET;
  t->remote_timeout = DNB_TMR_REMOTE_TIMEOUT_RESET;
}

static void program_timers(const struct dnb_dev *dev, const struct dnb_timers *t)
{
  wr(dev, DNB_REG_TMR_SBINIT_TIMEOUT, t->sbinit_timeout & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_MBINIT_TIMEOUT, t->mbinit_timeout & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_MBTRAIN_TIMEOUT, t->mbtrain_timeout & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_LINKINIT_TIMEOUT, t->linkinit_timeout & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_RESEND_TIMEOUT, t->resend_timeout & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_RESEND_LIMIT, t->resend_limit & DNB_TMR_COUNT_MASK);
  wr(dev, DNB_REG_TMR_PLL_RELOCK, t->pll_relock & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_COMPARE_LENGTH, t->compare_length & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_ACK_INTERVAL, t->ack_interval & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_NAK, t->nak & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_REPLAY, t->replay & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_ESCALATION_LIMIT, t->escalation_limit & DNB_TMR_COUNT_MASK);
  wr(dev, DNB_REG_TMR_LSM_TIMEOUT, t->lsm_timeout & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_CREDIT_RETURN, t->credit_return & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_CREDIT_THRESHOLD, t->credit_threshold & DNB_TMR_COUNT_MASK);
  wr(dev, DNB_REG_TMR_PARTIAL_FLIT, t->partial_flit & DNB_TMR_VALUE_MASK);
  wr(dev, DNB_REG_TMR_REMOTE_TIMEOUT, t->remote_timeout & DNB_TMR_VALUE_MASK);
}

int dnb_link_bring_up(const struct dnb_dev *dev, const struct dnb_link_cfg *cfg)
{
  struct dnb_caps caps;
  uint32_t link_cfg;
  uint32_t ctrl;
  uint32_t status;
  uint32_t irq;
  uint32_t m;
  uint32_t n;
  int rc;

  if (dev == 0 || cfg == 0) {
    return DNB_EINVAL;
  }
  rc = dnb_probe(dev, &caps);
  if (rc != DNB_OK) {
    return rc;
  }

  /* Start from a disabled link so that the new settings apply to this training. */
  ctrl = rd(dev, DNB_REG_LINK_CTRL) & ~(DNB_LINK_CTRL_LINK_EN_MASK | DNB_LINK_CTRL_PM_REQ_MASK);
  wr(dev, DNB_REG_LINK_CTRL, ctrl);

  if (cfg->timers != 0) {
    program_timers(dev, cfg->timers);
  }
  if (cfg->arb_weight != 0u) {
    wr(dev, DNB_REG_ARB_WEIGHT, cfg->arb_weight);
  }
  for (m = 0; m < caps.modules && m < DNB_NUM_MODULE_SLOTS; m++) {
    wr(dev, DNB_REG_EQ_PRESET(m), cfg->eq_preset[m]);
  }
  link_cfg = DNB_FIELD_PUT(DNB_LINK_CFG_FORMAT_MASK,
                           cfg->format_mask != 0u ? cfg->format_mask : caps.formats) |
             DNB_FIELD_PUT(DNB_LINK_CFG_MAX_RATE, cfg->limit_rate ? cfg->max_rate : caps.max_rate) |
             DNB_FIELD_PUT(DNB_LINK_CFG_MAX_MODULES,
                           cfg->max_modules != 0u ? cfg->max_modules : caps.modules) |
             DNB_FIELD_PUT(DNB_LINK_CFG_MAX_WIDTH, cfg->max_width) |
             DNB_FIELD_PUT(DNB_LINK_CFG_LOCAL_STACK_ID, cfg->local_stack_id);
  wr(dev, DNB_REG_LINK_CFG, link_cfg);
  wr(dev, DNB_REG_TRAIN_CFG, DNB_FIELD_PUT(DNB_TRAIN_CFG_LANE_ERR_LIMIT, cfg->lane_err_limit));

  /* Clear old causes and re-arm the first-error capture before enabling. */
  wr(dev, DNB_REG_IRQ_STATUS, DNB_IRQ_ALL);
  wr(dev, DNB_REG_FERR_STATUS, DNB_FERR_STATUS_VALID_MASK | DNB_FERR_STATUS_MORE_MASK);
  wr(dev, DNB_REG_IRQ_ENABLE, cfg->irq_enable & DNB_IRQ_ALL);

  if (cfg->test_timers) {
    ctrl |= DNB_LINK_CTRL_TEST_TIMERS_MASK;
  } else {
    ctrl &= ~DNB_LINK_CTRL_TEST_TIMERS_MASK;
  }
  wr(dev, DNB_REG_LINK_CTRL, ctrl);
  wr(dev, DNB_REG_LINK_CTRL, ctrl | DNB_LINK_CTRL_LINK_EN_MASK);

  for (n = 0; n < dev->link_poll_limit; n++) {
    status = rd(dev, DNB_REG_LINK_STATUS);
    if ((status & DNB_LINK_STATUS_LINK_UP_MASK) != 0u) {
      if ((status & DNB_LINK_STATUS_WIDTH_MISMATCH_MASK) != 0u) {
        return DNB_EWIDTH;
      }
      return DNB_OK;
    }
    irq = rd(dev, DNB_REG_IRQ_STATUS);
    if ((irq & DNB_IRQ_TRAIN_ERROR) != 0u ||
        DNB_FIELD_GET(DNB_LINK_STATUS_LSM_STATE, status) == DNB_LSM_LINKERROR) {
      return DNB_ETRAIN;
    }
  }
  return DNB_ETIMEDOUT;
}

void dnb_link_disable(const struct dnb_dev *dev)
{
  uint32_t ctrl;

  ctrl = rd(dev, DNB_REG_LINK_CTRL);
  wr(dev, DNB_REG_LINK_CTRL, ctrl & ~(DNB_LINK_CTRL_LINK_EN_MASK | DNB_LINK_CTRL_PM_REQ_MASK));
}

void dnb_read_status(const struct dnb_dev *dev, struct dnb_status *st)
{
  uint32_t s;
  uint32_t p;
  uint32_t t;

  if (st == 0) {
    return;
  }
  s = rd(dev, DNB_REG_LINK_STATUS);
  p = rd(dev, DNB_REG_LINK_PARAMS);
  t = rd(dev, DNB_REG_TRAIN_STATUS);
  st->link_up = DNB_FIELD_GET(DNB_LINK_STATUS_LINK_UP, s);
  st->width_mismatch = DNB_FIELD_GET(DNB_LINK_STATUS_WIDTH_MISMATCH, s);
  st->sb_up = DNB_FIELD_GET(DNB_LINK_STATUS_SB_UP, s);
  st->ltsm_state = DNB_FIELD_GET(DNB_LINK_STATUS_LTSM_STATE, s);
  st->lsm_state = DNB_FIELD_GET(DNB_LINK_STATUS_LSM_STATE, s);
  st->rate = DNB_FIELD_GET(DNB_LINK_PARAMS_RATE, p);
  st->format = DNB_FIELD_GET(DNB_LINK_PARAMS_FORMAT, p);
  st->width = DNB_FIELD_GET(DNB_LINK_PARAMS_WIDTH, p);
  st->module_mask = DNB_FIELD_GET(DNB_LINK_PARAMS_MODULE_MASK, p);
  st->active_lanes = DNB_FIELD_GET(DNB_LINK_PARAMS_ACTIVE_LANES, p);
  st->attempt = DNB_FIELD_GET(DNB_TRAIN_STATUS_ATTEMPT, t);
  st->reversed = DNB_FIELD_GET(DNB_TRAIN_STATUS_REVERSED, t);
  st->lane_repair = rd(dev, DNB_REG_LANE_REPAIR);
  st->partner_cap_phy = rd(dev, DNB_REG_PARTNER_CAP_PHY);
  st->partner_link = rd(dev, DNB_REG_PARTNER_LINK);
}

uint64_t dnb_read_time(const struct dnb_dev *dev)
{
  uint32_t hi;
  uint32_t hi2;
  uint32_t lo;

  /* HI, LO, HI: if the high word moved, the low word wrapped in between; read it again. */
  hi = rd(dev, DNB_REG_TIME_HI);
  lo = rd(dev, DNB_REG_TIME_LO);
  hi2 = rd(dev, DNB_REG_TIME_HI);
  if (hi2 != hi) {
    lo = rd(dev, DNB_REG_TIME_LO);
  }
  return ((uint64_t)hi2 << 32) | lo;
}

void dnb_read_counters(const struct dnb_dev *dev, uint32_t counts[DNB_NUM_COUNTERS])
{
  uint32_t i;

  for (i = 0; i < DNB_NUM_COUNTERS; i++) {
    counts[i] = rd(dev, DNB_REG_CNT(i));
  }
}

void dnb_clear_counters(const struct dnb_dev *dev)
{
  wr(dev, DNB_REG_CNT_CTRL, DNB_CNT_CTRL_CLEAR_MASK);
}

uint32_t dnb_read_lane_errors(const struct dnb_dev *dev, uint32_t module, uint32_t lane)
{
  wr(dev, DNB_REG_LANE_SEL, DNB_FIELD_PUT(DNB_LANE_SEL_MODULE, module) |
                                DNB_FIELD_PUT(DNB_LANE_SEL_LANE, lane));
  return DNB_FIELD_GET(DNB_LANE_ERR_COUNT, rd(dev, DNB_REG_LANE_ERR));
}

void dnb_read_first_error(const struct dnb_dev *dev, struct dnb_first_error *fe)
{
  uint32_t s;
  uint32_t c;

  s = rd(dev, DNB_REG_FERR_STATUS);
  c = rd(dev, DNB_REG_FERR_CODE);
  fe->valid = DNB_FIELD_GET(DNB_FERR_STATUS_VALID, s);
  fe->more = DNB_FIELD_GET(DNB_FERR_STATUS_MORE, s);
  fe->code = DNB_FIELD_GET(DNB_FERR_CODE_CODE, c);
  fe->source = DNB_FIELD_GET(DNB_FERR_CODE_SOURCE, c);
  fe->time = ((uint64_t)rd(dev, DNB_REG_FERR_TIME_HI) << 32) | rd(dev, DNB_REG_FERR_TIME_LO);
  fe->context = rd(dev, DNB_REG_FERR_CONTEXT);
  fe->state = rd(dev, DNB_REG_FERR_STATE);
}

/* Wait until the mailbox is idle and return its status in *status; DNB_ETIMEDOUT if it stays
 * busy for mbox_poll_limit reads. */
static int mbox_wait_idle(const struct dnb_dev *dev, uint32_t *status)
{
  uint32_t n;
  uint32_t s;

  for (n = 0; n < dev->mbox_poll_limit; n++) {
    s = rd(dev, DNB_REG_MBOX_STATUS);
    if ((s & DNB_MBOX_STATUS_BUSY_MASK) == 0u) {
      *status = s;
      return DNB_OK;
    }
  }
  return DNB_ETIMEDOUT;
}

static int mbox_access(const struct dnb_dev *dev, uint32_t addr, uint32_t wdata, int write,
                       uint32_t *rdata)
{
  uint32_t s;
  int rc;

  if ((addr & 0x3u) != 0u || addr >= DNB_REG_SPACE_BYTES) {
    return DNB_EINVAL;
  }
  if ((rd(dev, DNB_REG_LINK_STATUS) & DNB_LINK_STATUS_SB_UP_MASK) == 0u) {
    return DNB_ENOSB;
  }
  /* A busy mailbox refuses writes to its registers (PSLVERR): wait for it first. */
  rc = mbox_wait_idle(dev, &s);
  if (rc != DNB_OK) {
    return DNB_EBUSY;
  }
  wr(dev, DNB_REG_MBOX_ADDR, DNB_FIELD_PUT(DNB_MBOX_ADDR_ADDR, addr) | DNB_MBOX_ADDR_STRB_MASK);
  if (write) {
    wr(dev, DNB_REG_MBOX_WDATA, wdata);
    wr(dev, DNB_REG_MBOX_CMD, DNB_MBOX_CMD_WRITE_MASK);
  } else {
    wr(dev, DNB_REG_MBOX_CMD, DNB_MBOX_CMD_READ_MASK);
  }
  /* The hardware ends every access by TMR_REMOTE_TIMEOUT; this bound only guards the software. */
  rc = mbox_wait_idle(dev, &s);
  if (rc != DNB_OK) {
    return DNB_ETIMEDOUT;
  }
  wr(dev, DNB_REG_MBOX_STATUS, DNB_MBOX_STATUS_DONE_MASK | DNB_MBOX_STATUS_ERROR_MASK);
  switch (DNB_FIELD_GET(DNB_MBOX_STATUS_ERR_CODE, s)) {
  case DNB_MBOX_OK:
    break;
  case DNB_MBOX_TIMEOUT:
    return DNB_ETIMEDOUT;
  case DNB_MBOX_REMOTE_ERROR:
    return DNB_EREMOTE;
  default:
    return DNB_ENOSB;
  }
  if (!write && rdata != 0) {
    *rdata = rd(dev, DNB_REG_MBOX_RDATA);
  }
  return DNB_OK;
}

int dnb_remote_read(const struct dnb_dev *dev, uint32_t addr, uint32_t *data)
{
  if (data == 0) {
    return DNB_EINVAL;
  }
  return mbox_access(dev, addr, 0u, 0, data);
}

int dnb_remote_write(const struct dnb_dev *dev, uint32_t addr, uint32_t data)
{
  return mbox_access(dev, addr, data, 1, 0);
}

uint32_t dnb_irq_service(const struct dnb_dev *dev, struct dnb_irq_report *rep)
{
  uint32_t pending;

  pending = rd(dev, DNB_REG_IRQ_PENDING) & DNB_IRQ_ALL;
  if (rep != 0) {
    rep->causes = pending;
    rep->first_error.valid = 0u;
  }
  if ((pending & DNB_IRQ_FIRST_ERROR) != 0u && rep != 0) {
    dnb_read_first_error(dev, &rep->first_error);
  }
  /* Clear only what was seen: a cause raised after the read stays pending for the next call. */
  if (pending != 0u) {
    wr(dev, DNB_REG_IRQ_STATUS, pending);
  }
  /* Re-arm the capture after clearing its cause, so that an error captured from now on raises
   * FIRST_ERROR again instead of being cleared by the write above. */
  if ((pending & DNB_IRQ_FIRST_ERROR) != 0u) {
    wr(dev, DNB_REG_FERR_STATUS, DNB_FERR_STATUS_VALID_MASK | DNB_FERR_STATUS_MORE_MASK);
  }
  return pending;
}

/* ---------------------------------------------------------------------------------------------
 * Margin sweeps and link health
 * ------------------------------------------------------------------------------------------- */

/* The transmitter's PRBS on its lanes that carry no data (the partner sweeps them in ACTIVE). */
void dnb_margin_tx_prbs(const struct dnb_dev *dev, int on)
{
  uint32_t c = rd(dev, DNB_REG_MARGIN_CTRL) & ~DNB_MARGIN_CTRL_TX_PRBS_MASK;
  wr(dev, DNB_REG_MARGIN_CTRL, c | (on ? DNB_MARGIN_CTRL_TX_PRBS_MASK : 0u));
}

/* Run one MARGIN_ACTIVE sweep and wait for its end. Returns DNB_OK when it ended normally (DONE),
 * DNB_ETRAIN when it was aborted (a retrain or an abort), DNB_EBUSY when a sweep was running,
 * DNB_ETIMEDOUT when it did not end within poll_limit reads, DNB_EINVAL for bad arguments. The
 * last MARGIN_STATUS value goes to *status (REFUSED tells that a data lane was skipped). */
int dnb_margin_sweep(const struct dnb_dev *dev, const struct dnb_margin_cfg *cfg, uint32_t *status)
{
  uint32_t c;
  uint32_t s;
  uint32_t n;
  int k;

  if (cfg == 0 || status == 0 || cfg->module >= DNB_NUM_MODULE_SLOTS || cfg->phase_steps > 15u ||
      cfg->vref_steps > 15u || cfg->err_limit > 0xFFFFu) {
    return DNB_EINVAL;
  }
  s = rd(dev, DNB_REG_MARGIN_STATUS);
  *status = s;
  if ((s & DNB_MARGIN_STATUS_BUSY_MASK) != 0u) {
    return DNB_EBUSY;
  }
  for (k = 0; k < 3; k++) {
    wr(dev, DNB_REG_MARGIN_LANES(k), cfg->lane_mask[k]);
  }
  c = rd(dev, DNB_REG_MARGIN_CTRL) & DNB_MARGIN_CTRL_TX_PRBS_MASK; /* keep the transmit side */
  c |= DNB_FIELD_PUT(DNB_MARGIN_CTRL_MODE, DNB_MARGIN_MODE_ACTIVE);
  c |= DNB_FIELD_PUT(DNB_MARGIN_CTRL_MODULE, cfg->module);
  c |= DNB_FIELD_PUT(DNB_MARGIN_CTRL_PHASE_STEPS, cfg->phase_steps);
  c |= DNB_FIELD_PUT(DNB_MARGIN_CTRL_VREF_STEPS, cfg->vref_steps);
  c |= DNB_FIELD_PUT(DNB_MARGIN_CTRL_ERR_LIMIT, cfg->err_limit);
  wr(dev, DNB_REG_MARGIN_CTRL, c);
  wr(dev, DNB_REG_MARGIN_CMD, DNB_MARGIN_CMD_START_MASK);
  for (n = 0; n < cfg->poll_limit; n++) {
    s = rd(dev, DNB_REG_MARGIN_STATUS);
    if ((s & DNB_MARGIN_STATUS_BUSY_MASK) == 0u) {
      *status = s;
      return ((s & DNB_MARGIN_STATUS_DONE_MASK) != 0u) ? DNB_OK : DNB_ETRAIN;
    }
  }
  *status = s;
  return DNB_ETIMEDOUT;
}

void dnb_margin_abort(const struct dnb_dev *dev)
{
  wr(dev, DNB_REG_MARGIN_CMD, DNB_MARGIN_CMD_ABORT_MASK);
}

/* One results RAM word: the summary (step 0) or a step's error count. The word is valid 4 cycles
 * after the select write, which every register access outlasts. */
uint32_t dnb_margin_read_word(const struct dnb_dev *dev, uint32_t lane, uint32_t dir,
                              uint32_t step)
{
  wr(dev, DNB_REG_MARGIN_RES_SEL, DNB_FIELD_PUT(DNB_MARGIN_RES_SEL_LANE, lane) |
                                      DNB_FIELD_PUT(DNB_MARGIN_RES_SEL_DIR, dir) |
                                      DNB_FIELD_PUT(DNB_MARGIN_RES_SEL_STEP, step));
  return rd(dev, DNB_REG_MARGIN_RES) & 0xFFFFu;
}

void dnb_margin_read_lane(const struct dnb_dev *dev, uint32_t lane, struct dnb_margin_lane *res)
{
  uint32_t dir;
  uint32_t w;

  for (dir = 0; dir < 4u; dir++) {
    w = dnb_margin_read_word(dev, lane, dir, 0u);
    res->margin[dir] = DNB_FIELD_GET(DNB_MARGIN_SUM_MARGIN, w);
    res->measured[dir] = (w & DNB_MARGIN_SUM_MEASURED_MASK) != 0u;
    res->no_edge[dir] = (w & DNB_MARGIN_SUM_NO_EDGE_MASK) != 0u;
    res->skipped[dir] = (w & DNB_MARGIN_SUM_SKIPPED_MASK) != 0u;
  }
}

/* Error-rate windows in ACTIVE (HEALTH_WINDOW keeps its value), the threshold, the minimum sweep
 * margin and whether a degrading lane asks for a retrain. */
void dnb_health_config(const struct dnb_dev *dev, int enable, int auto_retrain,
                       uint32_t min_margin, uint32_t threshold)
{
  wr(dev, DNB_REG_HEALTH_THRESHOLD, threshold & 0xFFFFu);
  wr(dev, DNB_REG_HEALTH_CTRL, (enable ? DNB_HEALTH_CTRL_EN_MASK : 0u) |
                                   (auto_retrain ? DNB_HEALTH_CTRL_AUTO_RETRAIN_MASK : 0u) |
                                   DNB_FIELD_PUT(DNB_HEALTH_CTRL_MIN_MARGIN, min_margin));
}

void dnb_health_read(const struct dnb_dev *dev, struct dnb_health_status *st)
{
  uint32_t s = rd(dev, DNB_REG_HEALTH_STATUS);
  st->degraded = (s & DNB_HEALTH_STATUS_DEGRADED_MASK) != 0u;
  st->module = DNB_FIELD_GET(DNB_HEALTH_STATUS_MODULE, s);
  st->lane = DNB_FIELD_GET(DNB_HEALTH_STATUS_LANE, s);
}

/* Clear the degrading marks: the lanes are no longer failed at the next retrain. */
void dnb_health_clear(const struct dnb_dev *dev)
{
  wr(dev, DNB_REG_HEALTH_STATUS, DNB_HEALTH_STATUS_DEGRADED_MASK);
}
