/*
 * dnb_drv.h - small driver for the Danube-D2D die-to-die link controller.
 *
 * Link bring-up, status, counters, remote register access through the mailbox and interrupt
 * service. Register access goes through two functions the integrator provides (below); the driver
 * keeps no global state and never blocks without a bound: every wait is a poll with a limit taken
 * from struct dnb_dev.
 */
#ifndef DNB_DRV_H
#define DNB_DRV_H

#include <stdint.h>

#include "dnb_regs.h"

/* Return codes (0 = success). */
#define DNB_OK         0
#define DNB_ENODEV     (-1) /* VERSION.BLOCK_ID does not match */
#define DNB_ETIMEDOUT  (-2) /* a bounded poll ran out */
#define DNB_ETRAIN     (-3) /* training failed (TRAINERROR) or the link went to LINKERROR */
#define DNB_EBUSY      (-4) /* the mailbox is busy */
#define DNB_EREMOTE    (-5) /* the partner answered the remote access with an error */
#define DNB_ENOSB      (-6) /* the sideband is not initialized */
#define DNB_EINVAL     (-7) /* bad argument */
#define DNB_EWIDTH     (-8) /* link up, but the partner's protocol data width differs */

/* One instance of the block. base is the APB base address as the integrator's access functions
 * understand it; ctx is passed through untouched. The poll limits count register reads. */
struct dnb_dev {
  uintptr_t base;
  void *ctx;
  uint32_t link_poll_limit; /* reads of LINK_STATUS while waiting for link up */
  uint32_t mbox_poll_limit; /* reads of MBOX_STATUS while waiting for a remote access */
};

/* Provided by the integrator: one aligned 32-bit APB read or write at base + offset. */
uint32_t dnb_reg_read32(const struct dnb_dev *dev, uint32_t offset);
void dnb_reg_write32(const struct dnb_dev *dev, uint32_t offset, uint32_t value);

/* Capabilities decoded from the CAP_* registers. */
struct dnb_caps {
  uint32_t version;
  uint32_t modules;
  uint32_t lanes;
  uint32_t spares;
  uint32_t max_rate; /* DNB_RATE_* */
  uint32_t formats;  /* DNB_FMT_MASK_* */
  uint32_t fdi_bytes;
  uint32_t axi_data_w;
  uint32_t wr_tags;
  uint32_t rd_tags;
  uint32_t retry_flits;
};

/* Timer values in lclk cycles (counts for the _limit and _threshold fields). */
struct dnb_timers {
  uint32_t sbinit_timeout;
  uint32_t mbinit_timeout;
  uint32_t mbtrain_timeout;
  uint32_t linkinit_timeout;
  uint32_t resend_timeout;
  uint32_t resend_limit;
  uint32_t pll_relock;
  uint32_t compare_length;
  uint32_t ack_interval;
  uint32_t nak;
  uint32_t replay;
  uint32_t escalation_limit;
  uint32_t lsm_timeout;
  uint32_t credit_return;
  uint32_t credit_threshold;
  uint32_t partial_flit;
  uint32_t remote_timeout;
};

/* Link configuration for dnb_link_bring_up(). */
struct dnb_link_cfg {
  int test_timers;                /* nonzero: use the test-length timer values */
  const struct dnb_timers *timers; /* NULL: leave the timer registers as they are */
  uint32_t format_mask;           /* DNB_FMT_MASK_*; 0: every supported format */
  int limit_rate;                 /* nonzero: offer at most max_rate; 0: the top supported rate */
  uint32_t max_rate;              /* DNB_RATE_*, used when limit_rate is nonzero */
  uint32_t max_modules;           /* 0: every module */
  uint32_t max_width;             /* DNB_WIDTH_* */
  uint32_t local_stack_id;
  uint32_t lane_err_limit;
  uint32_t arb_weight;            /* ARB_WEIGHT register value; 0: keep the reset weights */
  uint32_t eq_preset[DNB_NUM_MODULE_SLOTS]; /* EQ_PRESET_M<m> values for present modules */
  uint32_t irq_enable;            /* IRQ_ENABLE value (DNB_IRQ_*) */
};

/* Link status decoded from the status registers. */
struct dnb_status {
  uint32_t link_up;
  uint32_t width_mismatch;
  uint32_t sb_up;
  uint32_t ltsm_state;
  uint32_t lsm_state; /* DNB_LSM_* */
  uint32_t rate;      /* DNB_RATE_* */
  uint32_t format;    /* DNB_FMT_* */
  uint32_t width;     /* DNB_WIDTH_* */
  uint32_t module_mask;
  uint32_t active_lanes;
  uint32_t attempt;
  uint32_t reversed;
  uint32_t lane_repair; /* LANE_REPAIR register value */
  uint32_t partner_cap_phy;
  uint32_t partner_link;
};

/* First-error capture. */
struct dnb_first_error {
  uint32_t valid;
  uint32_t more;
  uint32_t code;   /* DNB_ERR_* */
  uint32_t source; /* DNB_ERR_SRC_* */
  uint64_t time;
  uint32_t context;
  uint32_t state; /* FERR_STATE register value */
};

/* What one interrupt service found. */
struct dnb_irq_report {
  uint32_t causes; /* DNB_IRQ_* bits that were pending and are now cleared */
  struct dnb_first_error first_error; /* valid when causes has DNB_IRQ_FIRST_ERROR */
};

/* One margin sweep (chapter "Logical PHY", "Margin engine"): MARGIN_ACTIVE sweeps only the lanes
 * that carry no data; a lane of the mask that carries data is skipped (summaries SKIPPED). */
struct dnb_margin_cfg {
  uint32_t module;
  uint32_t lane_mask[3];  /* physical lanes 0-31, 32-63, 64-95 of the module */
  uint32_t phase_steps;   /* 1..15 */
  uint32_t vref_steps;    /* 1..15 */
  uint32_t err_limit;     /* error words a step may show and pass */
  uint32_t poll_limit;    /* MARGIN_STATUS reads before DNB_ETIMEDOUT */
};

/* The four direction summaries of one lane (DNB_MARGIN_DIR_* order). */
struct dnb_margin_lane {
  uint32_t margin[4];
  uint32_t measured[4];
  uint32_t no_edge[4];
  uint32_t skipped[4];
};

/* Link-health status (HEALTH_STATUS). */
struct dnb_health_status {
  uint32_t degraded;
  uint32_t module;  /* first lane marked degrading since the last clear */
  uint32_t lane;
};

int dnb_probe(const struct dnb_dev *dev, struct dnb_caps *caps);
void dnb_default_timers(struct dnb_timers *t);
int dnb_link_bring_up(const struct dnb_dev *dev, const struct dnb_link_cfg *cfg);
void dnb_link_disable(const struct dnb_dev *dev);
void dnb_read_status(const struct dnb_dev *dev, struct dnb_status *st);
uint64_t dnb_read_time(const struct dnb_dev *dev);
void dnb_read_counters(const struct dnb_dev *dev, uint32_t counts[DNB_NUM_COUNTERS]);
void dnb_clear_counters(const struct dnb_dev *dev);
uint32_t dnb_read_lane_errors(const struct dnb_dev *dev, uint32_t module, uint32_t lane);
void dnb_read_first_error(const struct dnb_dev *dev, struct dnb_first_error *fe);
int dnb_remote_read(const struct dnb_dev *dev, uint32_t addr, uint32_t *data);
int dnb_remote_write(const struct dnb_dev *dev, uint32_t addr, uint32_t data);
uint32_t dnb_irq_service(const struct dnb_dev *dev, struct dnb_irq_report *rep);
void dnb_margin_tx_prbs(const struct dnb_dev *dev, int on);
int dnb_margin_sweep(const struct dnb_dev *dev, const struct dnb_margin_cfg *cfg, uint32_t *status);
void dnb_margin_abort(const struct dnb_dev *dev);
uint32_t dnb_margin_read_word(const struct dnb_dev *dev, uint32_t lane, uint32_t dir,
                              uint32_t step);
void dnb_margin_read_lane(const struct dnb_dev *dev, uint32_t lane, struct dnb_margin_lane *res);
void dnb_health_config(const struct dnb_dev *dev, int enable, int auto_retrain,
                       uint32_t min_margin, uint32_t threshold);
void dnb_health_read(const struct dnb_dev *dev, struct dnb_health_status *st);
void dnb_health_clear(const struct dnb_dev *dev);

#endif /* DNB_DRV_H */
