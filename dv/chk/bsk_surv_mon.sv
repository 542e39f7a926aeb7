// ============================================================================
// bsk_surv_mon.sv : survivor and score checker at the softmax input
// ============================================================================

module bsk_surv_mon
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTER = 0,
    parameter int unsigned GROUP   = 8,
    parameter int unsigned NLANES  = LANES
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      valid,
    input logic                                      ready,
    input logic        [           1:0]              kind,
    input logic        [TILE_NUM_W-1:0]              tile_number,
    input logic        [   TOKEN_W-1:0]              token_base,
    input logic signed [    NLANES-1:0][SCORE_W-1:0] scores,
    input logic        [    NLANES-1:0]              keep,
    input logic signed [     GROUP-1:0][SCORE_W-1:0] m_tile,
    input logic        [     GROUP-1:0]              m_valid,
    input logic signed [     GROUP-1:0][SCORE_W-1:0] g_old,
    input logic        [     GROUP-1:0]              g_old_valid,
    input logic                                      job_last
);

  int              job;  // index into tb_pkg::surv_jobs, -1 between jobs
  int              tile;  // tile of that job
  bit              in_tile;
  int              seen;
  int              mismatches;
  longint unsigned slots;
  longint unsigned kept;
  bit              seen_pair                                             [longint unsigned];

  initial begin
    job        = -1;
    tile       = 0;
    in_tile    = 0;
    seen       = 0;
    mismatches = 0;
    slots      = 0;
    kept       = 0;
    tb_pkg::surv_monitors++;
  end

  final $display("survivor monitor %0d: %0d slots, %0d kept lanes, %0d mismatches", CLUSTER,
                 slots, kept, mismatches);

  function automatic void fail(input string text);
    mismatches++;
    tb_pkg::errors++;
    if (mismatches <= 20) $error("survivor monitor %0d: %s", CLUSTER, text);
  endfunction

  // ==========================================================================
  // Tile start
  // ==========================================================================

  function automatic bit start_matches(input int tile_index, input bit report);
    tb_pkg::surv_tile_t expected;
    expected = tb_pkg::surv_tiles[tile_index];
    if (tile_number != TILE_NUM_W'(expected.number)) begin
      if (report) fail($sformatf("tile number %0d, expected %0d", tile_number, expected.number));
      return 0;
    end
    if (m_valid != expected.m_valid[GROUP-1:0]) begin
      if (report)
        fail($sformatf(
             "tile %0d m_valid %h, expected %h",
             expected.number,
             m_valid,
             expected.m_valid[GROUP-1:0]
             ));
      return 0;
    end
    if (g_old_valid != expected.g_valid[GROUP-1:0]) begin
      if (report)
        fail($sformatf(
             "tile %0d g_old_valid %h, expected %h",
             expected.number,
             g_old_valid,
             expected.g_valid[GROUP-1:0]
             ));
      return 0;
    end
    for (int i = 0; i < GROUP; i++) begin
      if (m_valid[i] && longint'($signed(m_tile[i])) != expected.m_tile[i]) begin
        if (report)
          fail($sformatf(
               "tile %0d query %0d M %0d, expected %0d",
               expected.number,
               i,
               $signed(
                   m_tile[i]
               ),
               expected.m_tile[i]
               ));
        return 0;
      end
      if (g_old_valid[i] && longint'($signed(g_old[i])) != expected.g_old[i]) begin
        if (report)
          fail($sformatf(
               "tile %0d query %0d G %0d, expected %0d",
               expected.number,
               i,
               $signed(
                   g_old[i]
               ),
               expected.g_old[i]
               ));
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic void forget_job(input int number);
    longint unsigned keys[$];
    longint unsigned first;
    longint unsigned last;
    first = longint'(tb_pkg::surv_jobs[number].first_tile);
    last  = first + longint'(tb_pkg::surv_jobs[number].tiles);
    foreach (seen_pair[key]) begin
      if ((key >> 32) >= first && (key >> 32) < last) keys.push_back(key);
    end
    foreach (keys[n]) seen_pair.delete(keys[n]);
  endfunction

  function automatic bit restartable(input int number);
    return tb_pkg::surv_jobs[number].may_stop && tb_pkg::surv_jobs[number].required;
  endfunction

  function automatic void on_tile_start();
    // a job stopped by an error or abort may end anywhere
    if (job >= 0 && tb_pkg::surv_jobs[job].may_stop && (in_tile || tile_number == 0)) begin
      // a quiesced job runs again from tile 0, so it can be claimed again
      forget_job(job);
      if (tb_pkg::surv_jobs[job].owner == CLUSTER) tb_pkg::surv_jobs[job].claimed = 0;
      job     = -1;
      in_tile = 0;
    end
    if (in_tile) fail("tile start inside a tile");
    if (GROUP != tb_pkg::surv_group)
      fail($sformatf("GROUP %0d, vectors written for %0d", GROUP, tb_pkg::surv_group));
    if (job < 0) begin
      // claim the first waiting job whose first tile matches; a job that may
      // run again is taken over from the cluster that a fence stopped, and is
      // claimed again even after its last tile, because a quiesce can stop it
      // after that tile and before writeback. A job seen to its last tile is
      // taken again only when no waiting job matches, so that a run of equal
      // restartable jobs is not all charged to the first of them.
      for (int pass = 0; pass < 2 && job < 0; pass++) begin
        for (int n = 0; n < tb_pkg::surv_jobs.size(); n++) begin
          bit rerun;
          bit waiting;
          rerun = tb_pkg::surv_jobs[n].done && tb_pkg::surv_jobs[n].may_stop &&
                  tb_pkg::surv_jobs[n].required;
          waiting = !tb_pkg::surv_jobs[n].claimed ||
                    (restartable(n) && !tb_pkg::surv_jobs[n].done &&
                     tb_pkg::surv_jobs[n].owner != CLUSTER);
          if ((pass == 0 ? waiting : rerun) && tb_pkg::surv_jobs[n].tiles > 0 &&
              start_matches(tb_pkg::surv_jobs[n].first_tile, 0)) begin
            if (pass == 1) forget_job(n);
            job = n;
            tb_pkg::surv_jobs[n].claimed = 1;
            tb_pkg::surv_jobs[n].done    = 0;
            tb_pkg::surv_jobs[n].owner   = CLUSTER;
            break;
          end
        end
      end
      if (job < 0) begin
        fail($sformatf(
             "tile %0d start matches no expected job (m_valid %h, M[0] %0d)",
             tile_number,
             m_valid,
             m_tile[0]
             ));
        return;
      end
      tile = 0;
    end
    if (tile >= tb_pkg::surv_jobs[job].tiles) begin
      fail($sformatf(
           "job %h: more tiles than %0d", tb_pkg::surv_jobs[job].tag, tb_pkg::surv_jobs[job].tiles
           ));
      return;
    end
    void'(start_matches(tb_pkg::surv_jobs[job].first_tile + tile, 1));
    in_tile = 1;
    seen    = 0;
  endfunction

  // ==========================================================================
  // Slot
  // ==========================================================================

  function automatic void on_slot();
    int tile_index;
    if (job < 0 || !in_tile) begin
      if (job >= 0) fail("slot outside a tile");
      return;
    end
    tile_index = tb_pkg::surv_jobs[job].first_tile + tile;
    slots++;
    if (int'(token_base) / TILE_TOKENS != tb_pkg::surv_tiles[tile_index].number)
      fail($sformatf(
           "slot token_base %0d outside tile %0d", token_base, tb_pkg::surv_tiles[tile_index].number
           ));
    for (int lane = 0; lane < NLANES; lane++) begin
      int query;
      int token;
      longint unsigned key;
      query = lane % GROUP;
      token = int'(token_base) + lane / GROUP;
      key   = tb_pkg::surv_key(tile_index, token, query);
      if (keep[lane]) begin
        kept++;
        if (!tb_pkg::surv_pairs.exists(key)) begin
          fail($sformatf(
               "job %h token %0d query %0d kept, model prunes it (score %0d)",
               tb_pkg::surv_jobs[job].tag,
               token,
               query,
               $signed(
                   scores[lane]
               )
               ));
        end else begin
          if (longint'($signed(scores[lane])) != tb_pkg::surv_pairs[key])
            fail($sformatf(
                 "job %h token %0d query %0d score %0d, expected %0d",
                 tb_pkg::surv_jobs[job].tag,
                 token,
                 query,
                 $signed(
                     scores[lane]
                 ),
                 tb_pkg::surv_pairs[key]
                 ));
          if (seen_pair.exists(key))
            fail($sformatf(
                 "job %h token %0d query %0d sent twice", tb_pkg::surv_jobs[job].tag, token, query
                 ));
          seen_pair[key] = 1;
          seen++;
        end
      end else if (tb_pkg::surv_pairs.exists(key)) begin
        fail($sformatf(
             "job %h token %0d query %0d dropped, model keeps it (score %0d)",
             tb_pkg::surv_jobs[job].tag,
             token,
             query,
             tb_pkg::surv_pairs[key]
             ));
      end
    end
  endfunction

  // ==========================================================================
  // Tile end
  // ==========================================================================

  function automatic void on_tile_end();
    int tile_index;
    bit last;
    if (job < 0 || !in_tile) begin
      if (job >= 0) fail("tile end outside a tile");
      return;
    end
    tile_index = tb_pkg::surv_jobs[job].first_tile + tile;
    last = (tile == tb_pkg::surv_jobs[job].tiles - 1);
    if (seen != tb_pkg::surv_tiles[tile_index].count)
      fail($sformatf(
           "job %h tile %0d: %0d survivors seen, expected %0d",
           tb_pkg::surv_jobs[job].tag,
           tb_pkg::surv_tiles[tile_index].number,
           seen,
           tb_pkg::surv_tiles[tile_index].count
           ));
    if (job_last != last)
      fail($sformatf(
           "job %h tile %0d: job_last %0d, expected %0d",
           tb_pkg::surv_jobs[job].tag,
           tb_pkg::surv_tiles[tile_index].number,
           job_last,
           last
           ));
    in_tile = 0;
    tile++;
    if (last) begin
      tb_pkg::surv_jobs[job].done = 1;
      job = -1;
    end
  endfunction

  // ==========================================================================
  // Sampling
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      // a job cut by reset is run again from its start
      if (job >= 0) tb_pkg::surv_jobs[job].claimed = 0;
      tb_pkg::surv_reset();
      job     = -1;
      tile    = 0;
      in_tile = 0;
      seen_pair.delete();
    end else if (valid && ready && tb_pkg::surv_loaded) begin
      case (kind)
        REC_TILE_START: on_tile_start();
        REC_SLOT:       on_slot();
        REC_TILE_END:   on_tile_end();
        default:        fail($sformatf("record kind %0d", kind));
      endcase
    end
  end

  // ==========================================================================
  // Handshake
  // ==========================================================================

  property p_hold;
    // A stopped job may withdraw its pending record, so only a change under
    // valid is an error.
    @(posedge clk) rst_n && valid && !ready |=> !rst_n || !valid || $stable(
        {kind, tile_number, token_base, scores, keep, m_tile, m_valid, g_old, g_old_valid, job_last}
    );
  endproperty
  a_hold :
  assert property (p_hold)
  else begin
    tb_pkg::errors++;
    $error("survivor monitor %0d: record changed before it was taken", CLUSTER);
  end

  property p_known;
    @(posedge clk) rst_n && valid |-> !$isunknown(
        {kind, keep, job_last}
    );
  endproperty
  a_known :
  assert property (p_known)
  else begin
    tb_pkg::errors++;
    $error("survivor monitor %0d: record fields unknown", CLUSTER);
  end

endmodule
