// ============================================================================
// bsk_burst_xlate.sv : per-burst translation and append hazard at issue
// ============================================================================

module bsk_burst_xlate
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1,
    parameter int unsigned RD_PORTS = 1,
    parameter int unsigned ENTRIES  = 8,
    parameter int unsigned DEPTH    = 8,
    parameter int unsigned ISSUE_LANES    = 2 * CLUSTERS / RD_PORTS,
    parameter int unsigned READ_IDS       = RD_IDS
) (
    input logic clk,
    input logic rst_n,

    // Job context per cluster
    input logic [CLUSTERS-1:0][ADDR_W-1:0] job_bt_base,
    input logic [CLUSTERS-1:0][      31:0] job_bt_length,
    input logic [CLUSTERS-1:0][       7:0] job_tenant,
    input logic [CLUSTERS-1:0][ADDR_W-1:0] job_kv_base,
    input logic [CLUSTERS-1:0]             halted,

    // Kept translations: translator epoch, streams that drop theirs, and the
    // read IDs in use for the release of dropped ones
    input logic                     epoch_now,
    input logic [ISSUE_LANES/2-1:0] kept_clear,
    input logic [     READ_IDS-1:0] ids_busy,

    // Bursts from the splitter
    input  logic       in_valid,
    output logic       in_ready,
    input  fetch_req_t in_req,

    // Translator
    output logic                           xl_req_valid,
    input  logic                           xl_req_ready,
    output logic         [  CLUSTER_W-1:0] xl_req_cluster,
    output logic         [     ADDR_W-1:0] xl_req_bt_base,
    output logic         [    LPAGE_W-1:0] xl_req_lpage,
    output logic         [           31:0] xl_req_bt_length,
    output logic         [            7:0] xl_req_tenant,
    output logic         [XLATE_TAG_W-1:0] xl_req_tag,
    input  logic                           xl_rsp_valid,
    output logic                           xl_rsp_ready,
    input  logic         [      PPN_W-1:0] xl_rsp_ppn,
    input  logic                           xl_rsp_fault,
    input  fault_cause_e                   xl_rsp_cause,
    input  logic                           xl_rsp_epoch,
    input  logic         [XLATE_TAG_W-1:0] xl_rsp_tag,
    output logic                           xl_release_valid,
    output logic                           xl_release_epoch,

    // Append in-flight table
    input logic                           at_offered,
    input logic [ENTRIES-1:0]             at_valid,
    input logic [ENTRIES-1:0]             at_translated,
    input logic [ENTRIES-1:0][ADDR_W-1:0] at_kv_base,
    input logic [ENTRIES-1:0][ PPN_W-1:0] at_ppn,
    input logic [ENTRIES-1:0][       3:0] at_sector,

    // Translated bursts towards AR issue, key and value lanes per stream
    output logic         [ISSUE_LANES-1:0] out_valid,
    input  logic         [ISSUE_LANES-1:0] out_ready,
    output fetch_req_t   [ISSUE_LANES-1:0] out_req,
    output burst_xlate_t [ISSUE_LANES-1:0] out_xlate,

    // Accesses that ended after the reorder buffer
    input logic beat_release_valid,
    input logic beat_release_epoch,

    // Dropped bursts and translation faults
    output logic                 drop_valid,
    output logic [CLUSTER_W-1:0] drop_cluster,
    output logic                 fault_valid,
    output logic [CLUSTER_W-1:0] fault_cluster,

    // Bursts waiting on a lookup, a fill or a replay, and any burst held
    output logic lookup_busy,
    output logic occupied
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CIDX_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;

  // A one-cluster build indexes its single entry with a constant. Builds with
  // fewer than four clusters leave upper bits of the field unused.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [CIDX_W-1:0] cluster_index(input logic [CLUSTER_W-1:0] cluster);
    return (CLUSTERS > 1) ? CIDX_W'(cluster) : '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL
  localparam int unsigned RELEASE_W = 8;
  localparam int unsigned REPLAYS = 8;
  localparam int unsigned RQ_PTR_W = $clog2(REPLAYS);
  localparam int unsigned RETRY_WAIT = 15;
  localparam int unsigned LANE_W = (ISSUE_LANES > 1) ? $clog2(ISSUE_LANES) : 1;
  localparam int unsigned PORT_SHIFT = $clog2(RD_PORTS);
  localparam int unsigned STREAMS = ISSUE_LANES / 2;
  localparam int unsigned KEPT = OPEN_TILES * PAGES_PER_TILE;
  localparam int unsigned KEPT_W = $clog2(KEPT);
  localparam int unsigned KEPT_TAG_W = LPAGE_W - KEPT_W;
  localparam int unsigned KEPT_COUNT_W = KEPT_W + 1;

  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned stream_of(input logic [CLUSTER_W-1:0] cluster);
    return (STREAMS > 1) ? 32'(cluster >> PORT_SHIFT) : 0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Key bursts take the even lane of their stream and value bursts the odd one
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [LANE_W-1:0] lane_of(input fetch_req_t req);
    logic [CLUSTER_W-1:0] stream;
    stream = req.cluster >> PORT_SHIFT;
    return LANE_W'({stream, req.kind == CL_VALUE});
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Replay queue of held bursts
  // ==========================================================================

  // A held burst releases its translation and waits here in order. Only the
  // head is looked up again, and value bursts of a cluster that has one
  // waiting queue up behind it, so value beats keep their run order.
  fetch_req_t [ REPLAYS-1:0]             rq_req;
  logic       [RQ_PTR_W-1:0]             rq_wr_ptr;
  logic       [RQ_PTR_W-1:0]             rq_rd_ptr;
  logic       [  RQ_PTR_W:0]             rq_count;
  logic       [CLUSTERS-1:0][RQ_PTR_W:0] rq_values;
  logic                                  rq_outstanding;
  logic       [         3:0]             rq_wait;
  logic                                  rq_push;
  logic                                  rq_pop;
  fetch_req_t                            rq_push_req;
  fetch_req_t                            rq_head;

  assign rq_head = rq_req[rq_rd_ptr];

  // ==========================================================================
  // Lookup requests
  // ==========================================================================

  fetch_req_t                              lookup_req;
  logic                                    lookup_valid;
  logic                                    hold;
  logic                                    room;
  logic                                    replay_ready;
  logic                                    replay_room;
  logic                                    s2_valid;
  logic                                    s3_valid;
  logic       [ISSUE_LANES-1:0]            out_full;
  logic                                    lookup_held;
  logic                                    held_replay;
  logic                                    from_replay;
  logic                                    lookup_take;

  fetch_req_t [      DEPTH-1:0]            wait_req;
  logic       [      DEPTH-1:0]            wait_replay;
  logic       [      DEPTH-1:0]            wait_kept;
  logic       [      DEPTH-1:0]            wait_kept_epoch;
  logic       [      DEPTH-1:0][PPN_W-1:0] wait_kept_ppn;
  logic                                    in_kept;
  logic                                    kept_push;
  logic                                    kept_hit_epoch;
  logic       [      PPN_W-1:0]            kept_hit_ppn;
  logic       [      PTR_W-1:0]            wait_wr_ptr;
  logic       [      PTR_W-1:0]            wait_rd_ptr;
  logic       [        PTR_W:0]            wait_count;
  logic                                    wait_pop;

  assign hold = |(at_valid & ~at_translated);
  // New lookups leave room in the replay queue for every burst that could
  // still be held, so a held burst never stalls the responses behind it.
  assign room = (wait_count < (PTR_W + 1)'(DEPTH))
             && (32'(rq_count) + 32'(wait_count) + 32'(s2_valid) + 32'(s3_valid)
                 + 32'($countones(
      out_full
  )) < REPLAYS);
  assign replay_ready = (rq_count != '0) && !rq_outstanding && (rq_wait == '0);

  // A request once shown is held, with its source, until it is taken
  assign from_replay = lookup_held ? held_replay : replay_ready;
  assign lookup_req = from_replay ? rq_head : in_req;
  // A burst of a page whose translation its stream keeps skips the lookup
  // and waits in order with the others. A request already shown to the
  // translator stays there until taken.
  assign lookup_valid = lookup_held || (replay_ready && !hold && replay_room)
                       || (in_valid && !in_kept && !hold && room);
  assign lookup_take = lookup_valid && xl_req_ready;
  assign kept_push = in_valid && in_kept && !replay_ready && !hold && room;
  assign in_ready = kept_push
                 || (!from_replay && !in_kept && xl_req_ready && (lookup_held || (!hold && room)));
  assign replay_room = (wait_count < (PTR_W + 1)'(DEPTH));

  assign xl_req_valid = lookup_valid;
  assign xl_req_cluster = lookup_req.cluster;
  assign xl_req_bt_base = job_bt_base[cluster_index(lookup_req.cluster)];
  assign xl_req_lpage = lookup_req.lpage;
  assign xl_req_bt_length = job_bt_length[cluster_index(lookup_req.cluster)];
  assign xl_req_tenant = job_tenant[cluster_index(lookup_req.cluster)];
  assign xl_req_tag = XLATE_TAG_W'(wait_wr_ptr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_held <= 1'b0;
      held_replay <= 1'b0;
    end else begin
      lookup_held <= lookup_valid && !xl_req_ready;
      held_replay <= from_replay;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_wr_ptr <= '0;
      wait_rd_ptr <= '0;
      wait_count  <= '0;
    end else begin
      if (lookup_take || kept_push) begin
        wait_wr_ptr <= wait_wr_ptr + 1'b1;
      end
      if (wait_pop) begin
        wait_rd_ptr <= wait_rd_ptr + 1'b1;
      end
      wait_count <= wait_count + (PTR_W + 1)'(lookup_take || kept_push) - (PTR_W + 1)'(wait_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_take || kept_push) begin
      wait_req[wait_wr_ptr]        <= lookup_req;
      wait_replay[wait_wr_ptr]     <= from_replay && !kept_push;
      wait_kept[wait_wr_ptr]       <= kept_push;
      wait_kept_epoch[wait_wr_ptr] <= kept_hit_epoch;
      wait_kept_ppn[wait_wr_ptr]   <= kept_hit_ppn;
    end
  end

  // ==========================================================================
  // Responses and page base
  // ==========================================================================

  logic                                            advance;
  fetch_req_t                                      s2_req;
  logic                                            s2_replay;
  logic                                            s2_epoch;
  logic       [      PPN_W-1:0]                    s2_ppn;
  logic       [     PPN_W+14:0]                    s2_ppn_bytes;

  fetch_req_t                                      s3_req;
  logic                                            s3_replay;
  logic                                            s3_epoch;
  logic       [      PPN_W-1:0]                    s3_ppn;
  logic       [     ADDR_W-1:0]                    s3_page_base;
  fetch_req_t                                      head_req;
  logic                                            head_replay;
  logic                                            head_kept;
  logic                                            kept_pop;
  logic                                            kept_drop;
  logic                                            head_epoch;
  logic       [      PPN_W-1:0]                    head_ppn;
  logic                                            head_owned;
  logic                                            s2_owned;
  logic                                            s3_owned;
  logic                                            rsp_take;
  logic                                            rsp_drop;

  logic       [ISSUE_LANES-1:0]                    out_replay;
  logic       [ISSUE_LANES-1:0][PAGE_OFFSET_W-1:0] out_offset;
  logic       [ISSUE_LANES-1:0]                    out_hazard;
  logic       [ISSUE_LANES-1:0]                    out_behind;
  logic       [ISSUE_LANES-1:0]                    out_divert;
  logic       [ISSUE_LANES-1:0]                    out_retry;
  logic       [ISSUE_LANES-1:0]                    out_issue;
  logic       [ISSUE_LANES-1:0]                    out_leave;
  logic       [ISSUE_LANES-1:0]                    held_pick;
  logic       [     LANE_W-1:0]                    held_lane;
  logic                                            held_any;
  logic       [     LANE_W-1:0]                    s3_lane;

  // Responses pass through a two-entry skid, so the response ready comes from
  // its count and not from the lanes and AR issue behind the pipeline. A
  // response passes straight through while both entries are empty.
  typedef struct packed {
    logic [PPN_W-1:0]       ppn;
    logic                   fault;
    fault_cause_e           cause;
    logic                   epoch;
    logic [XLATE_TAG_W-1:0] tag;
  } xl_rsp_t;

  xl_rsp_t [1:0] rsp_entry;
  xl_rsp_t       rsp_in;
  // verilator lint_off UNUSEDSIGNAL
  // The response tag is compared with the queue head in the bound checker.
  xl_rsp_t       rsp;
  // verilator lint_on UNUSEDSIGNAL
  logic    [1:0] rsp_count;
  logic          rsp_head;
  logic          rsp_valid;
  logic          rsp_ready;
  logic          rsp_push;
  logic          rsp_pop;

  assign rsp_in.ppn   = xl_rsp_ppn;
  assign rsp_in.fault = xl_rsp_fault;
  assign rsp_in.cause = xl_rsp_cause;
  assign rsp_in.epoch = xl_rsp_epoch;
  assign rsp_in.tag   = xl_rsp_tag;

  assign xl_rsp_ready = rst_n && (rsp_count != 2'd2);
  assign rsp_valid    = (rsp_count != 2'd0) || xl_rsp_valid;
  assign rsp          = (rsp_count != 2'd0) ? rsp_entry[rsp_head] : rsp_in;
  assign rsp_pop      = rsp_take && (rsp_count != 2'd0);
  assign rsp_push     = xl_rsp_valid && xl_rsp_ready && ((rsp_count != 2'd0) || !rsp_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_count <= '0;
      rsp_head  <= 1'b0;
    end else begin
      if (rsp_pop) begin
        rsp_head <= !rsp_head;
      end
      rsp_count <= rsp_count + 2'(rsp_push) - 2'(rsp_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_push) begin
      rsp_entry[rsp_head^rsp_count[0]] <= rsp_in;
    end
  end

  assign head_req    = wait_req[wait_rd_ptr];
  assign head_replay = wait_replay[wait_rd_ptr];
  assign head_kept   = (wait_count != '0) && wait_kept[wait_rd_ptr];
  // A lane leaves its register on issue, or on a divert or retry, of which
  // one lane a cycle is taken. The pipeline waits only while the lane of its
  // oldest burst is full.
  always_comb begin
    held_pick = '0;
    held_any  = 1'b0;
    held_lane = '0;
    for (int j = 0; j < ISSUE_LANES; j++) begin
      if (!held_any && (out_divert[j] || out_retry[j])) begin
        held_any     = 1'b1;
        held_lane    = LANE_W'(j);
        held_pick[j] = 1'b1;
      end
    end
  end

  assign out_leave     = out_issue | held_pick;
  assign s3_lane       = (ISSUE_LANES > 1) ? lane_of(s3_req) : '0;
  assign advance       = !s3_valid || !out_full[s3_lane] || out_leave[s3_lane];
  assign rsp_ready     = rst_n && advance && !head_kept;
  assign rsp_take      = rsp_valid && rsp_ready;
  assign kept_pop      = rst_n && advance && head_kept;
  assign wait_pop      = rsp_take || kept_pop;
  assign rsp_drop      = rsp_take && (rsp.fault || halted[cluster_index(head_req.cluster)]);
  assign kept_drop     = kept_pop && halted[cluster_index(head_req.cluster)];
  assign head_epoch    = head_kept ? wait_kept_epoch[wait_rd_ptr] : rsp.epoch;
  assign head_ppn      = head_kept ? wait_kept_ppn[wait_rd_ptr] : rsp.ppn;

  assign drop_valid    = rsp_drop || kept_drop;
  assign drop_cluster  = head_req.cluster;
  assign fault_valid   = rsp_take && rsp.fault && (rsp.cause != FC_NONE);
  assign fault_cluster = head_req.cluster;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid     <= 1'b0;
      s2_req       <= '0;
      s2_replay    <= 1'b0;
      s2_epoch     <= 1'b0;
      s2_owned     <= 1'b0;
      s2_ppn       <= '0;
      s2_ppn_bytes <= '0;
      s3_valid     <= 1'b0;
      s3_req       <= '0;
      s3_replay    <= 1'b0;
      s3_epoch     <= 1'b0;
      s3_owned     <= 1'b0;
      s3_ppn       <= '0;
      s3_page_base <= '0;
      out_full     <= '0;
      out_replay   <= '0;
      out_offset   <= '0;
      out_req      <= '0;
      out_xlate    <= '0;
    end else begin
      out_full <= out_full & ~out_leave;
      if (advance) begin
        s2_valid  <= (rsp_take && !rsp_drop) || (kept_pop && !kept_drop);
        s2_req    <= head_req;
        s2_replay <= head_replay;
        s2_epoch  <= head_epoch;
        s2_owned  <= head_owned;
        s2_ppn    <= head_ppn;
        if (head_req.h128) begin
          s2_ppn_bytes <= ({15'd0, head_ppn} << 14) + ({15'd0, head_ppn} << 13);
        end else begin
          s2_ppn_bytes <= ({15'd0, head_ppn} << 13) + ({15'd0, head_ppn} << 12);
        end

        s3_valid     <= s2_valid;
        s3_req       <= s2_req;
        s3_replay    <= s2_replay;
        s3_epoch     <= s2_epoch;
        s3_owned     <= s2_owned;
        s3_ppn       <= s2_ppn;
        s3_page_base <= job_kv_base[cluster_index(s2_req.cluster)] + ADDR_W'(s2_ppn_bytes);

        if (s3_valid) begin
          out_full[s3_lane]             <= 1'b1;
          out_replay[s3_lane]           <= s3_replay;
          out_offset[s3_lane]           <= PAGE_OFFSET_W'(s3_req.addr);
          out_req[s3_lane]              <= s3_req;
          out_req[s3_lane].addr         <= s3_page_base + s3_req.addr;
          out_xlate[s3_lane].translated <= s3_owned;
          out_xlate[s3_lane].epoch      <= s3_epoch;
          out_xlate[s3_lane].ppn        <= s3_ppn;
        end
      end
    end
  end

  // ==========================================================================
  // Kept translations
  // ==========================================================================

  // Each stream keeps the translation of every page of its open tiles,
  // indexed by the page's place in the tile ring and tagged with the rest of
  // its number. An entry holds the count of its lookup's epoch, so a read
  // that uses it needs no count of its own.
  logic [STREAMS-1:0][     KEPT-1:0]                   kept_valid;
  logic [STREAMS-1:0][     KEPT-1:0]                   kept_epoch;
  logic [STREAMS-1:0][     KEPT-1:0][       PPN_W-1:0] kept_ppn;
  logic [STREAMS-1:0][     KEPT-1:0][  KEPT_TAG_W-1:0] kept_tag;
  logic [STREAMS-1:0][          1:0][KEPT_COUNT_W-1:0] kept_count;

  logic                                                epoch_last;
  logic                                                flip;
  logic                                                install;
  logic                                                install_new;
  logic [ KEPT_W-1:0]                                  install_index;
  logic                                                replace_valid;
  logic                                                replace_epoch;
  logic [        1:0][RELEASE_W-1:0]                   drop_owed;
  logic [        1:0][RELEASE_W-1:0]                   open_owed;
  logic [        1:0][RELEASE_W-1:0]                   closed_owed;
  logic [READ_IDS-1:0]                                  closed_ids;
  logic                                                closed_flush;
  logic                                                bank_close;

  always_comb begin
    int unsigned stream;
    logic [KEPT_W-1:0] index;
    stream = stream_of(in_req.cluster);
    index = in_req.lpage[KEPT_W-1:0];
    kept_hit_epoch = kept_epoch[stream][index];
    kept_hit_ppn = kept_ppn[stream][index];
    in_kept = !lookup_held && kept_valid[stream][index]
           && (kept_tag[stream][index] == in_req.lpage[LPAGE_W-1:KEPT_W])
           && (kept_epoch[stream][index] == epoch_now) && !kept_clear[stream];
  end

  // A key lookup installs its translation when its page has none in the
  // current epoch. The entry then holds the lookup's count. The value reads
  // of a retired tile can still use an entry that is replaced, so its count
  // is given back as for a drop.
  assign install_index = head_req.lpage[KEPT_W-1:0];

  always_comb begin
    int unsigned stream;
    stream = stream_of(head_req.cluster);
    install = rsp_take && !rsp_drop && (head_req.kind == CL_KEY) && (rsp.epoch == epoch_now)
           && !kept_clear[stream] && !flip;
    install_new = install && !(kept_valid[stream][install_index]
                              && (kept_tag[stream][install_index]
                                  == head_req.lpage[LPAGE_W-1:KEPT_W])
                              && (kept_epoch[stream][install_index] == rsp.epoch));
    replace_valid = install_new && kept_valid[stream][install_index];
    replace_epoch = kept_epoch[stream][install_index];
  end

  assign head_owned = !head_kept && !install_new;

  // A flip drops every entry of the old epoch, a stream that ends or stops
  // its job drops all of its own, and an install drops the entry it
  // replaces. Their counts are given back once every read in flight at the
  // drop has returned, because such a read may use one of them.
  assign flip = (epoch_now != epoch_last);

  always_comb begin
    drop_owed = '0;
    for (int t = 0; t < STREAMS; t++) begin
      for (int e = 0; e < 2; e++) begin
        if (kept_clear[t] || (flip && (e[0] == epoch_last))) begin
          drop_owed[e] = drop_owed[e] + RELEASE_W'(kept_count[t][e]);
        end
      end
    end
    if (replace_valid) begin
      drop_owed[replace_epoch] = drop_owed[replace_epoch] + RELEASE_W'(1);
    end
  end

  // Drops gather in an open bank. It closes with the read IDs then in use
  // and is given back when they are all free, so a stream of replacements
  // cannot hold back its own release. Every read that used a dropped entry
  // was issued before the drop, because a burst whose entry is dropped in
  // this cycle is not issued.
  assign closed_flush = (closed_ids == '0) && (closed_owed != '0);
  assign bank_close   = (closed_owed == '0) || closed_flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_last  <= 1'b0;
      kept_valid  <= '0;
      kept_count  <= '0;
      open_owed   <= '0;
      closed_owed <= '0;
      closed_ids  <= '0;
    end else begin
      epoch_last <= epoch_now;
      if (bank_close) begin
        closed_ids <= ids_busy;
        open_owed  <= '0;
        for (int e = 0; e < 2; e++) begin
          closed_owed[e] <= open_owed[e] + drop_owed[e];
        end
      end else begin
        closed_ids <= closed_ids & ids_busy;
        for (int e = 0; e < 2; e++) begin
          open_owed[e] <= open_owed[e] + drop_owed[e];
        end
      end
      for (int t = 0; t < STREAMS; t++) begin
        if (install_new && (stream_of(head_req.cluster) == t)) begin
          kept_valid[t][install_index] <= 1'b1;
          kept_count[t][rsp.epoch] <= kept_count[t][rsp.epoch] + KEPT_COUNT_W'(1)
              - KEPT_COUNT_W'(replace_valid && (replace_epoch == rsp.epoch));
          if (replace_valid && (replace_epoch != rsp.epoch)) begin
            kept_count[t][replace_epoch] <= kept_count[t][replace_epoch] - KEPT_COUNT_W'(1);
          end
        end
        if (flip) begin
          kept_valid[t] <= kept_valid[t] & (epoch_last ? ~kept_epoch[t] : kept_epoch[t]);
          kept_count[t][epoch_last] <= '0;
        end
        if (kept_clear[t]) begin
          kept_valid[t] <= '0;
          kept_count[t] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (install_new) begin
      kept_epoch[stream_of(head_req.cluster)][install_index] <= rsp.epoch;
      kept_ppn[stream_of(head_req.cluster)][install_index]   <= rsp.ppn;
      kept_tag[stream_of(head_req.cluster)][install_index]   <= head_req.lpage[LPAGE_W-1:KEPT_W];
    end
  end

  // ==========================================================================
  // Append hazard at issue
  // ==========================================================================

  // The table is compared in the cycle the burst is offered to AR issue, so a
  // packet registered while the burst waits for a read ID still holds it.
  always_comb begin
    for (int j = 0; j < ISSUE_LANES; j++) begin
      logic [3:0] span_last;
      logic [4:0] span_end;
      span_end = 5'(out_req[j].sector)
               + ((out_req[j].kind == CL_KEY) ? 5'(out_req[j].beats) - 5'd1 : 5'd2);
      span_last = (span_end > 5'd15) ? 4'd15 : 4'(span_end);
      out_hazard[j] = at_offered;
      for (int e = 0; e < ENTRIES; e++) begin
        if (at_valid[e] && !at_translated[e]) begin
          out_hazard[j] = 1'b1;
        end
        if (at_valid[e] && at_translated[e] && (at_kv_base[e] == job_kv_base[cluster_index(
                out_req[j].cluster
            )]) && (at_ppn[e] == out_xlate[j].ppn) && (at_sector[e] >= out_req[j].sector) &&
                (at_sector[e] <= span_last)) begin
          out_hazard[j] = 1'b1;
        end
      end
    end
  end

  // Value bursts of a cluster with a held value burst queue up behind it. A
  // burst that uses a kept translation goes back for a lookup of its own
  // when the entry is of an earlier epoch, or is dropped or replaced. A key
  // response at the head may replace an entry at the end of this
  // cycle. It is taken from the response valid rather than the install,
  // because the install depends on the lanes leaving.
  logic replace_near;

  assign replace_near = rsp_valid && !head_kept && (head_req.kind == CL_KEY);

  for (genvar j = 0; j < ISSUE_LANES; j++) begin : g_lane
    logic                     stale;
    logic                     alive;
    logic        [KEPT_W-1:0] index;
    int unsigned              stream;

    assign stream = stream_of(out_req[j].cluster);
    assign index = out_req[j].lpage[KEPT_W-1:0];
    assign alive  = kept_valid[stream][index]
                 && (kept_tag[stream][index] == out_req[j].lpage[LPAGE_W-1:KEPT_W])
                 && !(replace_near && (stream_of(
        head_req.cluster
    ) == stream) && (install_index == index) &&
        (head_req.lpage[LPAGE_W-1:KEPT_W] != out_req[j].lpage[LPAGE_W-1:KEPT_W]));
    assign stale  = !out_xlate[j].translated
                 && ((out_xlate[j].epoch != epoch_now) || kept_clear[stream] || !alive);
    assign out_behind[j] = (out_req[j].kind == CL_VALUE) && !out_replay[j]
                        && (rq_values[cluster_index(
        out_req[j].cluster
    )] != '0);
    assign out_valid[j] = out_full[j] && !out_hazard[j] && !out_behind[j] && !stale;
    assign out_issue[j] = out_valid[j] && out_ready[j];
    assign out_divert[j] = out_full[j] && !out_replay[j]
                        && (out_hazard[j] || out_behind[j] || stale);
    assign out_retry[j] = out_full[j] && out_replay[j] && (out_hazard[j] || stale);
  end

  // ==========================================================================
  // Replay queue updates
  // ==========================================================================

  assign rq_push = held_any && out_divert[held_lane];
  // A held burst goes back with its page offset, as it came from the splitter
  always_comb begin
    rq_push_req      = out_req[held_lane];
    rq_push_req.addr = ADDR_W'(out_offset[held_lane]);
  end
  assign rq_pop = (|(out_issue & out_replay)) || (rsp_drop && head_replay);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_wr_ptr      <= '0;
      rq_rd_ptr      <= '0;
      rq_count       <= '0;
      rq_values      <= '0;
      rq_outstanding <= 1'b0;
      rq_wait        <= '0;
    end else begin
      if (rq_wait != '0) begin
        rq_wait <= rq_wait - 4'd1;
      end
      if (lookup_take && from_replay) begin
        rq_outstanding <= 1'b1;
      end
      if (held_any && out_retry[held_lane]) begin
        rq_outstanding <= 1'b0;
        rq_wait        <= 4'(RETRY_WAIT);
      end
      if (rq_pop) begin
        rq_outstanding <= 1'b0;
        rq_rd_ptr      <= rq_rd_ptr + 1'b1;
      end
      if (rq_push) begin
        rq_wr_ptr <= rq_wr_ptr + 1'b1;
      end
      rq_count <= rq_count + (RQ_PTR_W + 1)'(rq_push) - (RQ_PTR_W + 1)'(rq_pop);
      for (int c = 0; c < CLUSTERS; c++) begin
        rq_values[c] <= rq_values[c]
                      + (RQ_PTR_W + 1)'(rq_push && (rq_push_req.kind == CL_VALUE)
                                        && (rq_push_req.cluster == CLUSTER_W'(c)))
                      - (RQ_PTR_W + 1)'(rq_pop && (rq_head.kind == CL_VALUE)
                                        && (rq_head.cluster == CLUSTER_W'(c)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rq_push) begin
      rq_req[rq_wr_ptr] <= rq_push_req;
    end
  end

  assign lookup_busy = in_valid || lookup_held || (wait_count != '0) || s2_valid || s3_valid
                     || (rq_count != '0);
  assign occupied = lookup_busy || (out_full != '0);

  // ==========================================================================
  // Epoch releases, one a cycle to the translator
  // ==========================================================================

  logic [1:0][RELEASE_W-1:0] release_owed;
  logic                      release_pick;
  logic                      release_hazard;

  assign release_hazard   = held_any && out_xlate[held_lane].translated;
  assign release_pick     = (release_owed[0] == '0);
  assign xl_release_valid = (release_owed[0] != '0) || (release_owed[1] != '0);
  assign xl_release_epoch = release_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_owed <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        release_owed[e] <= release_owed[e]
                         + RELEASE_W'(rsp_drop && (rsp.epoch == e[0]))
                         + RELEASE_W'(release_hazard && (out_xlate[held_lane].epoch == e[0]))
                         + RELEASE_W'(beat_release_valid && (beat_release_epoch == e[0]))
                         + (closed_flush ? closed_owed[e] : '0)
                         - RELEASE_W'(xl_release_valid && (release_pick == e[0]));
      end
    end
  end

endmodule
