// dnb_tx_tag_table: tag free list and per-ID acceptance order of one direction (writes or reads).
//
// Function: tags come first from a counter of never-used tags (0, 1, .., TAGS-1 after reset) and
//   then from a FIFO of released tags, so no vector is searched. Each tag records its original ID,
//   whether it was answered locally or failed by the link, and its place in the list of its ID:
//   a head flag and a pointer to its successor. A new tag is appended behind the tail of its ID
//   (the busy tag of that ID without successor, found by comparing the ID with every entry) or
//   becomes head when the ID has none. Releasing a head hands the head flag to its successor. At
//   link_lost every busy forwarded tag becomes failed. While limit_on is high only tags below
//   limit are allocated (the partner's tag count toward a narrower partner, chapter "Protocol
//   layer", DW15): a fresh tag at the limit waits, and a released tag at or above it that reaches
//   the FIFO head is moved to the tail in a cycle without a release (one per cycle).
// Latency: every status output is a register, updated on the edge after the event; promote_* of
//   cycle n + 1 names the successor that became head through a release in cycle n.
// Handshakes: alloc_valid only with alloc_ready; alloc_tag is the tag taken by that allocation.
//   release_valid only for a busy head tag, at most one per cycle.
// Reset: synchronous; every tag free, status vectors 0. ID and successor registers are not reset.
module dnb_tx_tag_table #(
    parameter int unsigned TAGS = 64,
    parameter int unsigned ID_W = 8
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Allocation
    output logic alloc_ready,
    output logic [dnb_pkg::clog2_min1(TAGS)-1:0] alloc_tag,
    input logic alloc_valid,
    input logic [ID_W-1:0] alloc_id,
    input logic alloc_local,  // answered locally, not forwarded
    input logic alloc_failed,  // SLVERR is due to the link
    // Tag limit: allocate only tags below limit while limit_on
    input logic limit_on,
    input logic [$clog2(TAGS+1)-1:0] limit,
    // Link loss: every busy forwarded tag fails
    input logic link_lost,
    // Release of a head tag
    input logic release_valid,
    input logic [dnb_pkg::clog2_min1(TAGS)-1:0] release_tag,
    // Status
    output logic [TAGS-1:0] busy,
    output logic [TAGS-1:0] head,
    output logic [TAGS-1:0] local_answer,
    output logic [TAGS-1:0] failed,
    output logic [TAGS-1:0][ID_W-1:0] id,
    output logic promote_valid,
    output logic [dnb_pkg::clog2_min1(TAGS)-1:0] promote_tag
);

  localparam int unsigned TAG_W = dnb_pkg::clog2_min1(TAGS);
  localparam int unsigned FRESH_W = $clog2(TAGS + 1);
  localparam logic [FRESH_W-1:0] FRESH_END = FRESH_W'(TAGS);

  if ((TAGS < 2) || (TAGS > 256) || ((TAGS & (TAGS - 1)) != 0)) begin : g_bad_tags
    $error("dnb_tx_tag_table: TAGS must be a power of 2 between 2 and 256");
  end
  if ((ID_W < 1) || (ID_W > 8)) begin : g_bad_id_w
    $error("dnb_tx_tag_table: ID_W must be between 1 and 8");
  end

  // Free list
  logic [       FRESH_W-1:0]            fresh_q;
  logic [       FRESH_W-1:0]            fresh_d;
  logic                                 fresh_avail;
  logic                                 fresh_in_limit;
  logic                                 head_in_limit;
  logic                                 recycle;
  logic                                 free_wr_valid;
  logic [         TAG_W-1:0]            free_wr_data;
  logic                                 free_rd_valid;
  logic [         TAG_W-1:0]            free_rd_data;
  logic                                 free_wr_ready;
  logic                                 free_pop;
  logic [$clog2(TAGS+2)-1:0]            free_count;

  // Per-tag state
  logic [          TAGS-1:0]            busy_q;
  logic [          TAGS-1:0]            head_q;
  logic [          TAGS-1:0]            local_q;
  logic [          TAGS-1:0]            failed_q;
  logic [          TAGS-1:0]            has_next_q;
  logic [          TAGS-1:0][TAG_W-1:0] next_q;
  logic [          TAGS-1:0][ ID_W-1:0] id_q;
  logic [          TAGS-1:0]            busy_d;
  logic [          TAGS-1:0]            head_d;
  logic [          TAGS-1:0]            local_d;
  logic [          TAGS-1:0]            failed_d;
  logic [          TAGS-1:0]            has_next_d;

  // Events decoded per tag
  logic [          TAGS-1:0]            alloc_hit;
  logic [          TAGS-1:0]            release_hit;
  logic [          TAGS-1:0]            tail_match;
  logic [          TAGS-1:0]            promote_hit;
  logic                                 append;
  logic                                 rel_has_next;
  logic [         TAG_W-1:0]            rel_next;
  logic                                 promote_valid_q;
  logic [         TAG_W-1:0]            promote_tag_q;

  // ---------------------------------------------------------------------------------------------
  // Free list: never-used tags first, then released tags in release order
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    fresh_in_limit = !limit_on || (fresh_q < limit);
    head_in_limit  = !limit_on || (FRESH_W'(free_rd_data) < limit);
    fresh_avail    = (fresh_q != FRESH_END) && fresh_in_limit;
    alloc_ready    = fresh_avail || (free_rd_valid && head_in_limit);
    alloc_tag      = fresh_avail ? fresh_q[TAG_W-1:0] : free_rd_data;
    // A head outside the limit goes to the tail when the write port is free.
    recycle        = free_rd_valid && !head_in_limit && !release_valid;
    free_pop       = (alloc_valid && !fresh_avail) || recycle;
    free_wr_valid  = release_valid || recycle;
    free_wr_data   = release_valid ? release_tag : free_rd_data;
    fresh_d        = fresh_q + FRESH_W'(alloc_valid && fresh_avail);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= fresh_d;
    end
  end

  // Holds every released tag: at most TAGS tags exist, and one entry more keeps it from ever being
  // full, so it never refuses a release or a head moved to the tail.
  dnb_fifo_sync #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS + 1)
  ) u_free_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(free_wr_valid),
      .wr_ready(free_wr_ready),
      .wr_data (free_wr_data),
      .rd_valid(free_rd_valid),
      .rd_ready(free_pop),
      .rd_data (free_rd_data),
      .count   (free_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Event decode. A tail being released this cycle is not appended to: the new tag becomes head.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      alloc_hit[t] = alloc_valid && (alloc_tag == TAG_W'(t));
      release_hit[t] = release_valid && (release_tag == TAG_W'(t));
      tail_match[t] = alloc_valid && busy_q[t] && !has_next_q[t] && (id_q[t] == alloc_id) &&
          !release_hit[t];
    end
    append = (tail_match != '0);
  end

  // Successor of the released head: one read of the successor table.
  always_comb begin
    rel_has_next = release_valid && has_next_q[release_tag];
    rel_next     = next_q[release_tag];
    for (int unsigned t = 0; t < TAGS; t++) begin
      promote_hit[t] = rel_has_next && (rel_next == TAG_W'(t));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state per tag
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      busy_d[t] = busy_q[t];
      if (alloc_hit[t]) begin
        busy_d[t] = 1'b1;
      end else if (release_hit[t]) begin
        busy_d[t] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      head_d[t] = head_q[t];
      if (alloc_hit[t]) begin
        head_d[t] = !append;
      end else if (release_hit[t]) begin
        head_d[t] = 1'b0;
      end else if (promote_hit[t]) begin
        head_d[t] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      has_next_d[t] = has_next_q[t];
      if (alloc_hit[t] || release_hit[t]) begin
        has_next_d[t] = 1'b0;
      end else if (tail_match[t]) begin
        has_next_d[t] = 1'b1;
      end
    end
  end

  // A tag allocated in the cycle of a link loss is already marked local by the caller.
  always_comb begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      local_d[t]  = local_q[t];
      failed_d[t] = failed_q[t];
      if (alloc_hit[t]) begin
        local_d[t]  = alloc_local;
        failed_d[t] = alloc_failed;
      end else if (release_hit[t]) begin
        local_d[t]  = 1'b0;
        failed_d[t] = 1'b0;
      end else if (link_lost && busy_q[t] && !local_q[t]) begin
        failed_d[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q          <= '0;
      head_q          <= '0;
      has_next_q      <= '0;
      local_q         <= '0;
      failed_q        <= '0;
      promote_valid_q <= 1'b0;
    end else begin
      busy_q          <= busy_d;
      head_q          <= head_d;
      has_next_q      <= has_next_d;
      local_q         <= local_d;
      failed_q        <= failed_d;
      promote_valid_q <= rel_has_next;
    end
  end

  // Datapath: ID and successor written with enables, never reset.
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      if (alloc_hit[t]) begin
        id_q[t] <= alloc_id;
      end
      if (tail_match[t]) begin
        next_q[t] <= alloc_tag;
      end
    end
    if (rel_has_next) begin
      promote_tag_q <= rel_next;
    end
  end

  // The free FIFO never refuses a write (at most TAGS tags exist); its count is not needed.
  (* maybe_unused *) logic unused_free_status;
  assign unused_free_status = free_wr_ready ^ (^free_count);

  always_comb begin
    busy          = busy_q;
    head          = head_q;
    local_answer  = local_q;
    failed        = failed_q;
    id            = id_q;
    promote_valid = promote_valid_q;
    promote_tag   = promote_tag_q;
  end

endmodule
