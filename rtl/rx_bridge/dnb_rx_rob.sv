// dnb_rx_rob: read reorder buffer (aclk): R intake, beat slots, per-tag lists, reservations.
//
// Function: rob_beats slots of {RDATA, RRESP, RUSER} in one dnb_ram_1r1w; free slots from a
//   counter of never-used slots, then a FIFO of returned slots (no search). The R queue head of
//   the current epoch (aclk view usable, no loss this cycle, same epoch) is accepted when it names
//   a busy, forwarded, not failed read tag with a reservation that has received fewer than
//   ARLEN + 1 beats; it goes into a free slot at the tail of its tag's list (head, tail, count per
//   tag; a successor per slot). Any other current beat is a message error, and so is an RLAST that
//   disagrees with the count (the count wins); beats of other epochs are dropped. The head waits
//   only when no slot is free (a read longer than the buffer reuses the slots its returned beats
//   free). The R return engine dequeues one tag's head beat per cycle (slot free at once), or
//   takes the acceptable head beat shown on byp_* (bypass): then no slot, RAM write or list entry
//   is used. rob_free counts unreserved slots: the tracker's reservation subtracts, rsv_release
//   adds one.
// Latency: a beat accepted in t is counted from t + 1; a dequeue in t has its data in t + 1.
// Handshakes: q_ready high in cycles in which the head is accepted or dropped; deq_valid only
//   for a tag whose count is not 0. deq_onehot is deq_tag one-hot; deq_load names the next
//   dequeue tag (deq_load_onehot), whose head slot is then held in a register.
// Reset: synchronous; every slot free, every list empty, rob_free = rob_beats. RAM, pointers and
//   data registers are not reset.
module dnb_rx_rob #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input logic clk,
    input logic rst_n,
    // aclk link view
    input logic usable,
    input logic [dnb_rx_pkg::EPOCH_W-1:0] epoch,
    input logic link_lost,
    // R crossing queue head: {epoch, RDATA, r_meta_t}
    input logic q_valid,
    output logic q_ready,
    input logic [dnb_rx_pkg::EPOCH_W+dnb_rx_pkg::r_entry_w(CFG.axi_data_w)-1:0] q_data,
    // Read tag status from the tracker
    input logic [CFG.rd_tags-1:0] rd_busy,
    input logic [CFG.rd_tags-1:0] rd_local,
    input logic [CFG.rd_tags-1:0] rd_failed,
    input logic [CFG.rd_tags-1:0][7:0] rd_len,
    // Reservation at the AR handshake of a forwarded read
    input logic rsv_valid,
    input logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] rsv_tag,
    input logic [$clog2(CFG.rob_beats+1)-1:0] rsv_slots,
    output logic [$clog2(CFG.rob_beats+1)-1:0] rob_free,
    // Tag released by the return engine (the R handshake with RLAST)
    input logic release_valid,
    input logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] release_tag,
    // Dequeue of one beat by the return engine, and one reserved slot released
    output logic [CFG.rd_tags-1:0] has_beat,
    output logic [CFG.rd_tags-1:0] reserved,
    input logic deq_valid,
    input logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] deq_tag,
    input logic [CFG.rd_tags-1:0] deq_onehot,
    // The dequeue tag of the next cycle: deq_load_onehot becomes deq_onehot when deq_load
    input logic deq_load,
    input logic [CFG.rd_tags-1:0] deq_load_onehot,
    input logic rsv_release,
    output logic [CFG.axi_data_w+2+CFG.axi_user_w-1:0] rdata,
    // Bypass: the head beat, acceptable in this cycle, taken by the return engine when bypass
    output logic byp_valid,
    output logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] byp_tag,
    output logic [CFG.axi_data_w+2+CFG.axi_user_w-1:0] byp_data,
    input logic bypass,
    // Message errors of the R intake
    output logic msg_error,
    output logic [dnb_rx_pkg::MSG_CTX_W-1:0] msg_error_context
);

  localparam int unsigned TAGS = CFG.rd_tags;
  localparam int unsigned SLOTS = CFG.rob_beats;
  localparam int TW = dnb_pkg::clog2_min1(CFG.rd_tags);
  localparam int SLW = $clog2(SLOTS);
  localparam int FRESH_W = $clog2(SLOTS + 1);
  localparam int RC_W = $clog2(SLOTS + 1);
  localparam int BEATS_W = 9;  // ARLEN + 1, up to 256
  localparam int EW = dnb_rx_pkg::EPOCH_W;
  localparam int MW = dnb_rx_pkg::R_META_W;
  localparam int DW = CFG.axi_data_w;
  localparam int UW = CFG.axi_user_w;
  localparam int RE = dnb_rx_pkg::r_entry_w(DW);
  localparam int SLOT_DW = DW + 2 + UW;
  localparam logic [FRESH_W-1:0] FRESH_END = FRESH_W'(SLOTS);

  if ((SLOTS < 2) || (SLOTS > 256)) begin : g_bad_rob
    $error("dnb_rx_rob: rob_beats must be between 2 and 256");
  end
  if (TAGS > (1 << dnb_rx_pkg::TAG_W)) begin : g_bad_tags
    $error("dnb_rx_rob: more read tags than the message tag field holds");
  end

  // Intake
  logic                [             EW-1:0]              q_epoch;
  dnb_rx_pkg::r_meta_t                                    q_meta;
  logic                [             TW-1:0]              q_tag;
  logic                                                   tag_in_range;
  logic                                                   head_ok;
  logic                                                   beat_ok;
  logic                                                   slot_avail;
  logic                                                   accept;
  logic                                                   store;
  logic                                                   last_expected;
  logic                                                   last_error;
  logic                [        BEATS_W-1:0]              q_rcv;

  // Free slots
  logic                [        FRESH_W-1:0]              fresh_q;
  logic                                                   fresh_avail;
  logic                                                   free_rd_valid;
  logic                [            SLW-1:0]              free_rd_data;
  logic                                                   free_wr_ready;
  logic                [$clog2(SLOTS+1)-1:0]              free_count;
  logic                                                   free_pop;
  logic                [            SLW-1:0]              wslot;

  // Per-tag lists and per-slot successors
  logic                [           TAGS-1:0]              rsv_q;
  logic                [           TAGS-1:0][BEATS_W-1:0] rcv_q;
  logic                [           TAGS-1:0][   RC_W-1:0] cnt_q;
  logic                [           TAGS-1:0][    SLW-1:0] hslot_q;
  logic                [           TAGS-1:0][    SLW-1:0] tslot_q;
  logic                [          SLOTS-1:0][    SLW-1:0] next_q;
  logic                [            SLW-1:0]              deq_slot;
  logic                [            SLW-1:0]              deq_slot_q;
  logic                [            SLW-1:0]              load_hslot;
  logic                                                   load_head_write;
  logic                                                   cur_head_write;
  logic                [           TAGS-1:0]              cnt_one;
  logic                [           TAGS-1:0]              head_write;
  logic                [            SLW-1:0]              deq_next;
  logic                                                   deq_single;
  logic                                                   append_link;
  logic                [           TAGS-1:0]              acc_hit;
  logic                [           TAGS-1:0]              store_hit;
  logic                [           TAGS-1:0]              deq_hit;
  logic                [           TAGS-1:0]              rel_hit;
  logic                [           RC_W-1:0]              rob_free_q;
  logic                [        SLOT_DW-1:0]              wdata;

  // ---------------------------------------------------------------------------------------------
  // R intake
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    q_epoch = q_data[RE+:EW];
    q_meta = dnb_rx_pkg::r_meta_t'(q_data[MW-1:0]);
    q_tag = q_meta.tag[TW-1:0];
    tag_in_range = (32'(q_meta.tag) < TAGS);
    head_ok = usable && !link_lost && (q_epoch == epoch);
    q_rcv = rcv_q[q_tag];
    beat_ok = tag_in_range && rd_busy[q_tag] && !rd_local[q_tag] && !rd_failed[q_tag] &&
        rsv_q[q_tag] && (q_rcv <= BEATS_W'(rd_len[q_tag]));
    slot_avail = fresh_avail || free_rd_valid;
    accept = q_valid && head_ok && beat_ok && (slot_avail || bypass);
    store = accept && !bypass;
    q_ready = accept || (q_valid && !(head_ok && beat_ok));
    last_expected = (q_rcv == BEATS_W'(rd_len[q_tag]));
    last_error = accept && (q_meta.last != last_expected);
    msg_error = (q_valid && head_ok && !beat_ok) || last_error;
    msg_error_context = dnb_rx_pkg::msg_context(dnb_pkg::MSG_R, q_meta.tag);
    wdata = {q_data[MW+:DW], q_meta.resp, q_meta.user[UW-1:0]};
    byp_valid = q_valid && head_ok && beat_ok;
    byp_tag = q_tag;
    byp_data = wdata;
  end

  // ---------------------------------------------------------------------------------------------
  // Free slots: never-used slots first, then returned slots in return order
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    fresh_avail = (fresh_q != FRESH_END);
    wslot       = fresh_avail ? fresh_q[SLW-1:0] : free_rd_data;
    free_pop    = store && !fresh_avail;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (store && fresh_avail) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // Holds every returned slot: at most SLOTS exist, so it never refuses one.
  dnb_fifo_sync #(
      .WIDTH(SLW),
      .DEPTH(SLOTS)
  ) u_free_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(deq_valid),
      .wr_ready(free_wr_ready),
      .wr_data (deq_slot),
      .rd_valid(free_rd_valid),
      .rd_ready(free_pop),
      .rd_data (free_rd_data),
      .count   (free_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Slot RAM: a slot is read only while it holds a beat and written only while free, so a read
  // never meets the write of its own address.
  // ---------------------------------------------------------------------------------------------
  dnb_ram_1r1w #(
      .WIDTH             (SLOT_DW),
      .DEPTH             (SLOTS),
      .RDATA_HOLD        (1'b0),
      .COLLISION_OLD_DATA(1'b0)
  ) u_ram (
      .clk  (clk),
      .we   (store),
      .waddr(wslot),
      .wdata(wdata),
      .re   (deq_valid),
      .raddr(deq_slot),
      .rdata(rdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Lists. A dequeue of the only beat of a tag meeting an arrival for the same tag makes the
  // arrival the new head (its successor pointer is not written yet). The dequeue tag comes as a
  // one-hot register (deq_onehot), so the per-tag logic reads one bit and its count one AND-OR.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    deq_slot = deq_slot_q;
    deq_next = next_q[deq_slot];
    for (int unsigned t = 0; t < TAGS; t++) begin
      cnt_one[t] = (cnt_q[t] == RC_W'(1'b1));
    end
    deq_single  = |(deq_onehot & cnt_one);
    append_link = (cnt_q[q_tag] != '0) && !(deq_valid && (deq_tag == q_tag) && deq_single);
    for (int unsigned t = 0; t < TAGS; t++) begin
      acc_hit[t]    = accept && (q_tag == TW'(t));
      store_hit[t]  = store && (q_tag == TW'(t));
      deq_hit[t]    = deq_valid && deq_onehot[t];
      rel_hit[t]    = release_valid && (release_tag == TW'(t));
      head_write[t] = store_hit[t] && ((cnt_q[t] == '0) || (deq_hit[t] && deq_single));
    end
  end

  // Head slot of the dequeue tag in a register of its own, equal to hslot_q[deq_tag] (bound
  // checker): the slot RAM's read address, the free FIFO's write data and the successor lookup
  // start from it instead of a 64:1 selection behind the tag register. It follows the table's
  // update of that tag, and a new dequeue tag loads its entry as the table is written in the same
  // cycle (the return engine never loads the tag it dequeues in that cycle, so only an arrival
  // into an empty list can change the entry). Used only while the tag has beats.
  always_comb begin
    load_hslot = '0;
    for (int unsigned t = 0; t < TAGS; t++) begin
      load_hslot = load_hslot | (deq_load_onehot[t] ? hslot_q[t] : '0);
    end
    load_head_write = |(deq_load_onehot & head_write);
    cur_head_write  = |(deq_onehot & head_write);
  end

  always_ff @(posedge clk) begin
    if (deq_load) begin
      deq_slot_q <= load_head_write ? wslot : load_hslot;
    end else if (cur_head_write) begin
      deq_slot_q <= wslot;
    end else if (deq_valid) begin
      deq_slot_q <= deq_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_q <= '0;
      rsv_q <= '0;
      rcv_q <= '0;
    end else begin
      for (int unsigned t = 0; t < TAGS; t++) begin
        cnt_q[t] <= cnt_q[t] + RC_W'(store_hit[t]) - RC_W'(deq_hit[t]);
        if (rsv_valid && (rsv_tag == TW'(t))) begin
          rsv_q[t] <= 1'b1;
          rcv_q[t] <= '0;
        end else if (rel_hit[t]) begin
          rsv_q[t] <= 1'b0;
          rcv_q[t] <= '0;
        end else if (acc_hit[t]) begin
          rcv_q[t] <= rcv_q[t] + 1'b1;
        end
      end
    end
  end

  // Datapath: head and tail slots and successor pointers, written with enables, never reset.
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      if (store_hit[t]) begin
        tslot_q[t] <= wslot;
      end
      if (head_write[t]) begin
        hslot_q[t] <= wslot;
      end else if (deq_hit[t]) begin
        hslot_q[t] <= deq_next;
      end
    end
    // Only a non-empty list links the arrival behind its tail: the tail slot of an empty list
    // may already belong to another tag.
    if (store && append_link) begin
      next_q[tslot_q[q_tag]] <= wslot;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Unreserved slots
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rob_free_q <= RC_W'(SLOTS);
    end else begin
      rob_free_q <= rob_free_q - (rsv_valid ? rsv_slots : '0) + RC_W'(rsv_release);
    end
  end

  always_comb begin
    rob_free = rob_free_q;
    reserved = rsv_q;
    for (int unsigned t = 0; t < TAGS; t++) begin
      has_beat[t] = (cnt_q[t] != '0);
    end
  end

  // The free FIFO never refuses a slot (at most SLOTS exist); the message's user bits above the
  // local width are zero.
  (* maybe_unused *) logic unused_rob;
  assign unused_rob = free_wr_ready ^ (^free_count) ^ (^q_meta.user);

endmodule
