// ============================================================================
// tb_pkg.sv : testbench memory, settings and expected survivors
// ============================================================================

package tb_pkg;

  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS  = 512;
  localparam int unsigned GROUP_MAX  = 16;

  typedef logic [LINE_BITS-1:0]  line_t;
  typedef logic [LINE_BYTES-1:0] strb_t;

  // ==========================================================================
  // Settings
  // ==========================================================================

  int unsigned      cfg_latency  = 64;
  int unsigned      cfg_wr_latency = 32;
  int unsigned      cfg_rd_id_limit = 0;   // 0: not checked
  int unsigned      cfg_bp       = 0;
  bit               cfg_wr_stall = 0;   // AWREADY and WREADY held low
  bit               cfg_rd_in_order = 0;   // read bursts returned in issue order
  longint unsigned  cfg_timeout  = 64'd3_000_000;
  longint unsigned  cfg_seed     = 64'd1;
  int unsigned      errors       = 0;

  // Per-port overrides of latency and backpressure, 0 and -1 take the above
  localparam int unsigned PORTS_MAX = 2;
  int unsigned      cfg_port_latency [PORTS_MAX] = '{0, 0};
  int               cfg_port_bp      [PORTS_MAX] = '{-1, -1};

  function automatic int unsigned port_latency(input int unsigned port);
    return (cfg_port_latency[port] != 0) ? cfg_port_latency[port] : cfg_latency;
  endfunction

  function automatic int unsigned port_bp(input int unsigned port);
    return (cfg_port_bp[port] >= 0) ? cfg_port_bp[port] : cfg_bp;
  endfunction

  // Unwritten lines read back as a pattern, never as X
  localparam line_t UNWRITTEN = {16{32'hBAAD_F00D}};

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  function automatic longint unsigned rng_next(ref longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic longint unsigned rng_seed(input longint unsigned salt);
    longint unsigned state;
    state = cfg_seed * 64'h9E37_79B9_7F4A_7C15 + salt * 64'hBF58_476D_1CE4_E5B9 + 64'd1;
    if (state == 0) state = 64'd1;
    void'(rng_next(state));
    return state;
  endfunction

  // true with a probability of percent / 100
  function automatic bit rng_percent(ref longint unsigned state, input int unsigned percent);
    return (rng_next(state) % 100) < percent;
  endfunction

  // ==========================================================================
  // Memory
  // ==========================================================================

  line_t mem [longint unsigned];

  typedef struct {
    longint unsigned base;
    longint unsigned size;
    logic [1:0]      resp;
  } region_t;

  region_t rd_err[$];
  region_t wr_err[$];

  function automatic line_t mem_read(input longint unsigned addr);
    longint unsigned key;
    key = addr >> 6;
    if (mem.exists(key)) return mem[key];
    return UNWRITTEN;
  endfunction

  function automatic void mem_write(input longint unsigned addr, input line_t data,
                                    input strb_t strb);
    longint unsigned key;
    line_t line;
    key  = addr >> 6;
    line = mem_read(addr);
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (strb[b]) line[8*b +: 8] = data[8*b +: 8];
    end
    mem[key] = line;
  endfunction

  function automatic logic [15:0] mem_read16(input longint unsigned addr);
    line_t line;
    line = mem_read(addr);
    return line[8*(addr & 63) +: 16];
  endfunction

  function automatic logic [1:0] region_resp(ref region_t list[$], input longint unsigned addr,
                                             input strb_t strb);
    for (int n = 0; n < list.size(); n++) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        longint unsigned byte_addr;
        byte_addr = (addr & ~64'd63) + longint'(b);
        if (strb[b] && byte_addr >= list[n].base && byte_addr < list[n].base + list[n].size)
          return list[n].resp;
      end
    end
    return 2'b00;
  endfunction

  function automatic logic [1:0] rd_resp(input longint unsigned addr);
    return region_resp(rd_err, addr, '1);
  endfunction

  function automatic logic [1:0] wr_resp(input longint unsigned addr, input strb_t strb);
    return region_resp(wr_err, addr, strb);
  endfunction

  function automatic int load_hex(input string path);
    int fd;
    int lines;
    string text;
    longint unsigned addr;
    line_t data;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    lines = 0;
    while (!$feof(fd)) begin
      text = "";
      void'($fgets(text, fd));
      if (text.len() < 2 || text[0] != "@") continue;
      if ($sscanf(text, "@%h %h", addr, data) == 2) begin
        mem[addr >> 6] = data;
        lines++;
      end
    end
    $fclose(fd);
    return lines;
  endfunction

  // ==========================================================================
  // Held transfers and watched regions
  // ==========================================================================

  // A read burst accepted while it touches a hold region keeps the data and
  // response of that moment and is not returned before the hold is released
  // or its own delay has passed. A write burst in a hold region gets no
  // response until then.
  typedef struct {
    longint unsigned base;
    longint unsigned size;
    longint unsigned cycles;   // 0: until released
  } hold_t;

  hold_t        rd_hold[$];
  hold_t        wr_hold[$];
  int unsigned  rd_hold_generation = 0;
  int unsigned  wr_hold_generation = 0;

  region_t      rd_forbid[$];
  region_t      wr_forbid[$];
  region_t      tracked[$];

  function automatic bit range_touches(input longint unsigned addr, input longint unsigned bytes,
                                       input longint unsigned base, input longint unsigned size);
    return addr < base + size && base < addr + bytes;
  endfunction

  // delay of a new burst: -1 free, 0 until released, otherwise cycles
  function automatic longint hold_delay(ref hold_t list[$], input longint unsigned addr,
                                        input longint unsigned bytes);
    foreach (list[n]) begin
      if (range_touches(addr, bytes, list[n].base, list[n].size)) return longint'(list[n].cycles);
    end
    return -1;
  endfunction

  function automatic int region_index(ref region_t list[$], input longint unsigned addr,
                                      input longint unsigned bytes);
    foreach (list[n]) begin
      if (range_touches(addr, bytes, list[n].base, list[n].size)) return n;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Expected survivor records, shared by every bound monitor
  // ==========================================================================

  typedef struct {
    longint unsigned tag;
    bit              may_stop;     // may be cut short by an error, abort or quiesce
    bit              required;     // must still be seen to its last tile
    int              tiles;
    int              first_tile;
    bit              claimed;
    int              owner;        // cluster whose monitor claimed it
    bit              done;
  } surv_job_t;

  typedef struct {
    int                      number;
    int                      count;
    logic [GROUP_MAX-1:0]    m_valid;
    logic [GROUP_MAX-1:0]    g_valid;
    longint                  m_tile [GROUP_MAX];
    longint                  g_old  [GROUP_MAX];
  } surv_tile_t;

  int          surv_group  = 8;
  bit          surv_loaded = 0;
  int          surv_monitors = 0;
  surv_job_t   surv_jobs[$];
  surv_tile_t  surv_tiles[$];
  longint      surv_pairs [longint unsigned];

  function automatic longint unsigned surv_key(input int tile_index, input int token,
                                               input int query);
    return (longint'(tile_index) << 32) | (longint'(token) << 5) | longint'(query);
  endfunction

  function automatic int load_surv(input string path);
    int fd;
    string text;
    string word;
    int number;
    longint unsigned tag;
    int partial;
    int tiles;
    int token;
    int query;
    longint score;
    surv_job_t job;
    surv_tile_t tile;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while (!$feof(fd)) begin
      text = "";
      void'($fgets(text, fd));
      if (text.len() < 2 || text[0] == "/") continue;
      void'($sscanf(text, "%s", word));
      if (word == "GROUP") begin
        void'($sscanf(text, "%s %d", word, surv_group));
      end else if (word == "JOB") begin
        void'($sscanf(text, "%s %d %h %d %d", word, number, tag, partial, tiles));
        job.tag        = tag;
        job.may_stop   = partial != 0;
        job.required   = partial != 1;
        job.tiles      = tiles;
        job.first_tile = surv_tiles.size();
        job.claimed    = 0;
        job.owner      = -1;
        job.done       = 0;
        surv_jobs.push_back(job);
      end else if (word == "TILE") begin
        int rest;
        string tail;
        void'($sscanf(text, "%s %d %d %h %h", word, tile.number, tile.count, tile.m_valid,
                      tile.g_valid));
        rest = 0;
        tail = text;
        // skip the five leading fields, then read 2 * GROUP signed values
        for (int f = 0; f < 5; f++) begin
          while (rest < tail.len() && tail[rest] == " ") rest++;
          while (rest < tail.len() && tail[rest] != " ") rest++;
        end
        for (int i = 0; i < GROUP_MAX; i++) begin
          tile.m_tile[i] = 0;
          tile.g_old[i]  = 0;
        end
        for (int i = 0; i < 2 * surv_group; i++) begin
          longint value;
          int start;
          while (rest < tail.len() && tail[rest] == " ") rest++;
          start = rest;
          while (rest < tail.len() && tail[rest] != " " && tail[rest] != "\n") rest++;
          void'($sscanf(tail.substr(start, rest - 1), "%d", value));
          if (i < surv_group) tile.m_tile[i] = value;
          else tile.g_old[i - surv_group] = value;
        end
        surv_tiles.push_back(tile);
      end else if (word == "P") begin
        void'($sscanf(text, "%s %d %d %d", word, token, query, score));
        surv_pairs[surv_key(surv_tiles.size() - 1, token, query)] = score;
      end
    end
    $fclose(fd);
    surv_loaded = 1;
    return surv_jobs.size();
  endfunction

  // every monitor sees the same reset, so this is idempotent
  function automatic void surv_reset();
    foreach (surv_jobs[n]) begin
      surv_jobs[n].claimed = 0;
      surv_jobs[n].done    = 0;
    end
  endfunction

  function automatic int surv_unfinished();
    int count;
    count = 0;
    foreach (surv_jobs[n]) begin
      if (surv_jobs[n].required && !surv_jobs[n].done) count++;
    end
    return count;
  endfunction

endpackage
