/*
 * dnb_sw_dpi.c - DPI-C glue that runs the shipped driver (sw/dnb_drv.c) in the two-die testbench.
 *
 * The driver's register accesses (dnb_reg_read32, dnb_reg_write32) must take simulated time: an
 * APB access lasts several pclk cycles. The simulator cannot call a time-consuming SystemVerilog
 * task from C, so each die's driver call runs on its own stack (ucontext): a register access
 * saves the driver's context and returns to the SystemVerilog side, which performs the access on
 * APB and resumes the driver with the result. Only one side runs at a time, so no locking is
 * needed and the order of events is deterministic.
 *
 *   dnb_sw_start(die, op, a0, a1)  starts a driver call; returns 1 while it waits for an access
 *   dnb_sw_access(die, &w, &a, &d) the access it waits for (write flag, offset, write data)
 *   dnb_sw_resume(die, rdata)      completes that access; returns 1 while another one waits
 *   dnb_sw_result(die, i)          result word i of the finished call (0: return code)
 */
#include <stdint.h>
#include <string.h>
#include <ucontext.h>

#include "../../sw/dnb_drv.h"

/* The simulator may build this file as C++; the DPI entry points keep C linkage. */
#ifdef __cplusplus
extern "C" {
#endif
int dnb_sw_start(int die, int op, int a0, int a1);
int dnb_sw_access(int die, int *write, int *offset, int *wdata);
int dnb_sw_resume(int die, int rdata);
int dnb_sw_result(int die, int idx);
#ifdef __cplusplus
}
#endif

#define DNB_SW_DIES 2
#define DNB_SW_STACK (256 * 1024)
#define DNB_SW_RESULTS 40

/* Driver calls, numbered as in dv/sw/dnb_sw_host.svh */
enum {
  DNB_SW_PROBE = 0,
  DNB_SW_BRING_UP = 1,
  DNB_SW_STATUS = 2,
  DNB_SW_COUNTERS = 3,
  DNB_SW_CLEAR_COUNTERS = 4,
  DNB_SW_REMOTE_READ = 5,
  DNB_SW_REMOTE_WRITE = 6,
  DNB_SW_IRQ_SERVICE = 7,
  DNB_SW_FIRST_ERROR = 8,
  DNB_SW_LANE_ERRORS = 9,
  DNB_SW_MARGIN_SWEEP = 10,
  DNB_SW_MARGIN_TX_PRBS = 11,
  DNB_SW_HEALTH = 12,
  DNB_SW_HEALTH_CLEAR = 13
};

struct dnb_sw_host {
  ucontext_t sv_ctx;
  ucontext_t drv_ctx;
  int running;
  int op;
  int arg[2];
  int acc_write;
  uint32_t acc_offset;
  uint32_t acc_wdata;
  uint32_t acc_rdata;
  int32_t result[DNB_SW_RESULTS];
  struct dnb_dev dev;
  char stack[DNB_SW_STACK];
};

static struct dnb_sw_host hosts[DNB_SW_DIES];

static struct dnb_sw_host *host_of(const struct dnb_dev *dev)
{
  return (struct dnb_sw_host *)dev->ctx;
}

/* One register access: hand it to the SystemVerilog side and wait for the result. */
uint32_t dnb_reg_read32(const struct dnb_dev *dev, uint32_t offset)
{
  struct dnb_sw_host *h = host_of(dev);
  h->acc_write = 0;
  h->acc_offset = offset;
  h->acc_wdata = 0;
  swapcontext(&h->drv_ctx, &h->sv_ctx);
  return h->acc_rdata;
}

void dnb_reg_write32(const struct dnb_dev *dev, uint32_t offset, uint32_t value)
{
  struct dnb_sw_host *h = host_of(dev);
  h->acc_write = 1;
  h->acc_offset = offset;
  h->acc_wdata = value;
  swapcontext(&h->drv_ctx, &h->sv_ctx);
}

static void run_bring_up(struct dnb_sw_host *h)
{
  struct dnb_link_cfg cfg;
  memset(&cfg, 0, sizeof(cfg));
  cfg.test_timers = 1;
  cfg.irq_enable = (uint32_t)h->arg[0];
  cfg.lane_err_limit = (uint32_t)h->arg[1];
  h->result[0] = dnb_link_bring_up(&h->dev, &cfg);
}

/* Margin sweep: a0 = module | phase_steps << 8 | vref_steps << 12, a1 = lane mask of lanes
 * 0-31. Results: 0 return code, 1 MARGIN_STATUS, then per lane of the mask (ascending, at most
 * 9) its four summary words (left, right, down, up). */
static void run_margin_sweep(struct dnb_sw_host *h)
{
  struct dnb_margin_cfg cfg;
  struct dnb_margin_lane lane;
  uint32_t status = 0;
  uint32_t mask = (uint32_t)h->arg[1];
  uint32_t l;
  int k = 2;
  int dir;
  memset(&cfg, 0, sizeof(cfg));
  cfg.module = (uint32_t)h->arg[0] & 0x3u;
  cfg.phase_steps = ((uint32_t)h->arg[0] >> 8) & 0xFu;
  cfg.vref_steps = ((uint32_t)h->arg[0] >> 12) & 0xFu;
  cfg.lane_mask[0] = mask;
  cfg.poll_limit = 20000u;
  h->result[0] = dnb_margin_sweep(&h->dev, &cfg, &status);
  h->result[1] = (int32_t)status;
  for (l = 0; l < 32u && k + 4 <= DNB_SW_RESULTS; l++) {
    if ((mask >> l) & 1u) {
      dnb_margin_read_lane(&h->dev, l, &lane);
      for (dir = 0; dir < 4; dir++) {
        h->result[k++] = (int32_t)(lane.margin[dir] | (lane.measured[dir] << 15) |
                                   (lane.no_edge[dir] << 14) | (lane.skipped[dir] << 13));
      }
    }
  }
}

static void run_status(struct dnb_sw_host *h)
{
  struct dnb_status st;
  dnb_read_status(&h->dev, &st);
  h->result[0] = DNB_OK;
  h->result[1] = (int32_t)st.link_up;
  h->result[2] = (int32_t)st.width_mismatch;
  h->result[3] = (int32_t)st.sb_up;
  h->result[4] = (int32_t)st.ltsm_state;
  h->result[5] = (int32_t)st.lsm_state;
  h->result[6] = (int32_t)st.rate;
  h->result[7] = (int32_t)st.format;
  h->result[8] = (int32_t)st.width;
  h->result[9] = (int32_t)st.module_mask;
  h->result[10] = (int32_t)st.active_lanes;
  h->result[11] = (int32_t)st.lane_repair;
  h->result[12] = (int32_t)st.partner_cap_phy;
}

static void run_first_error(struct dnb_sw_host *h, const struct dnb_first_error *fe, int base)
{
  h->result[base + 0] = (int32_t)fe->valid;
  h->result[base + 1] = (int32_t)fe->more;
  h->result[base + 2] = (int32_t)fe->code;
  h->result[base + 3] = (int32_t)fe->source;
  h->result[base + 4] = (int32_t)fe->context;
  h->result[base + 5] = (int32_t)fe->state;
}

static void run_op(struct dnb_sw_host *h)
{
  struct dnb_caps caps;
  uint32_t counts[DNB_NUM_COUNTERS];
  uint32_t data = 0;
  struct dnb_irq_report rep;
  struct dnb_first_error fe;
  int i;
  switch (h->op) {
    case DNB_SW_PROBE:
      h->result[0] = dnb_probe(&h->dev, &caps);
      h->result[1] = (int32_t)caps.modules;
      h->result[2] = (int32_t)caps.lanes;
      h->result[3] = (int32_t)caps.spares;
      h->result[4] = (int32_t)caps.max_rate;
      h->result[5] = (int32_t)caps.formats;
      h->result[6] = (int32_t)caps.fdi_bytes;
      h->result[7] = (int32_t)caps.axi_data_w;
      h->result[8] = (int32_t)caps.wr_tags;
      h->result[9] = (int32_t)caps.rd_tags;
      h->result[10] = (int32_t)caps.retry_flits;
      break;
    case DNB_SW_BRING_UP:
      run_bring_up(h);
      break;
    case DNB_SW_STATUS:
      run_status(h);
      break;
    case DNB_SW_COUNTERS:
      dnb_read_counters(&h->dev, counts);
      h->result[0] = DNB_OK;
      for (i = 0; i < DNB_NUM_COUNTERS && i + 1 < DNB_SW_RESULTS; i++) {
        h->result[i + 1] = (int32_t)counts[i];
      }
      break;
    case DNB_SW_CLEAR_COUNTERS:
      dnb_clear_counters(&h->dev);
      h->result[0] = DNB_OK;
      break;
    case DNB_SW_REMOTE_READ:
      h->result[0] = dnb_remote_read(&h->dev, (uint32_t)h->arg[0], &data);
      h->result[1] = (int32_t)data;
      break;
    case DNB_SW_REMOTE_WRITE:
      h->result[0] = dnb_remote_write(&h->dev, (uint32_t)h->arg[0], (uint32_t)h->arg[1]);
      break;
    case DNB_SW_IRQ_SERVICE:
      memset(&rep, 0, sizeof(rep));
      h->result[1] = (int32_t)dnb_irq_service(&h->dev, &rep);
      h->result[0] = DNB_OK;
      h->result[2] = (int32_t)rep.causes;
      run_first_error(h, &rep.first_error, 3);
      break;
    case DNB_SW_FIRST_ERROR:
      dnb_read_first_error(&h->dev, &fe);
      h->result[0] = DNB_OK;
      run_first_error(h, &fe, 1);
      break;
    case DNB_SW_MARGIN_SWEEP:
      run_margin_sweep(h);
      break;
    case DNB_SW_MARGIN_TX_PRBS:
      dnb_margin_tx_prbs(&h->dev, h->arg[0] != 0);
      h->result[0] = DNB_OK;
      break;
    case DNB_SW_HEALTH: {
      struct dnb_health_status hs;
      dnb_health_config(&h->dev, h->arg[0] & 1, (h->arg[0] >> 1) & 1,
                        ((uint32_t)h->arg[0] >> 8) & 0xFu, (uint32_t)h->arg[1]);
      dnb_health_read(&h->dev, &hs);
      h->result[0] = DNB_OK;
      h->result[1] = (int32_t)hs.degraded;
      h->result[2] = (int32_t)hs.module;
      h->result[3] = (int32_t)hs.lane;
      break;
    }
    case DNB_SW_HEALTH_CLEAR:
      dnb_health_clear(&h->dev);
      h->result[0] = DNB_OK;
      break;
    case DNB_SW_LANE_ERRORS:
      h->result[0] = DNB_OK;
      h->result[1] =
          (int32_t)dnb_read_lane_errors(&h->dev, (uint32_t)h->arg[0], (uint32_t)h->arg[1]);
      break;
    default:
      h->result[0] = DNB_EINVAL;
      break;
  }
}

/* Entry of a driver call on its own stack; returning resumes sv_ctx (uc_link). */
static void entry(int die)
{
  struct dnb_sw_host *h = &hosts[die];
  run_op(h);
  h->running = 0;
}

int dnb_sw_start(int die, int op, int a0, int a1)
{
  struct dnb_sw_host *h;
  if (die < 0 || die >= DNB_SW_DIES || hosts[die].running) {
    return -1;
  }
  h = &hosts[die];
  h->dev.base = 0;
  h->dev.ctx = h;
  h->dev.link_poll_limit = 200000;
  h->dev.mbox_poll_limit = 100000;
  h->op = op;
  h->arg[0] = a0;
  h->arg[1] = a1;
  memset(h->result, 0, sizeof(h->result));
  getcontext(&h->drv_ctx);
  h->drv_ctx.uc_stack.ss_sp = h->stack;
  h->drv_ctx.uc_stack.ss_size = sizeof(h->stack);
  h->drv_ctx.uc_link = &h->sv_ctx;
  makecontext(&h->drv_ctx, (void (*)(void))entry, 1, die);
  h->running = 1;
  swapcontext(&h->sv_ctx, &h->drv_ctx);
  return h->running;
}

int dnb_sw_access(int die, int *write, int *offset, int *wdata)
{
  struct dnb_sw_host *h = &hosts[die];
  *write = h->acc_write;
  *offset = (int)h->acc_offset;
  *wdata = (int)h->acc_wdata;
  return h->running;
}

int dnb_sw_resume(int die, int rdata)
{
  struct dnb_sw_host *h = &hosts[die];
  if (!h->running) {
    return 0;
  }
  h->acc_rdata = (uint32_t)rdata;
  swapcontext(&h->sv_ctx, &h->drv_ctx);
  return h->running;
}

int dnb_sw_result(int die, int idx)
{
  if (die < 0 || die >= DNB_SW_DIES || idx < 0 || idx >= DNB_SW_RESULTS) {
    return 0;
  }
  return hosts[die].result[idx];
}
