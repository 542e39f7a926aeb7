// ============================================================================
// bsk_key_window.sv : key phase cycle and beat counters of one port
// ============================================================================

module bsk_key_window
  import bsk_pkg::*;
#(
    parameter int unsigned STREAMS  = 1,
    parameter int unsigned STREAM_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [    STREAMS-1:0] job_start,
    input logic                   key_ar_valid,
    input logic [   STREAM_W-1:0] key_ar_stream,
    input logic                   beat_valid,
    input logic                   key_beat_valid,
    input logic [   STREAM_W-1:0] key_beat_stream,
    input logic [IDLE_CAUSES-1:0] idle_cause,

    output logic [31:0] key_cycles,
    output logic [31:0] key_beats,
    output logic [IDLE_CAUSES-1:0][31:0] key_idle
);

  // ==========================================================================
  // Registered bus events
  // ==========================================================================

  logic                   ar_valid;
  logic [   STREAM_W-1:0] ar_stream;
  logic                   beat;
  logic [IDLE_CAUSES-1:0] idle;
  logic                   commit;
  logic [   STREAM_W-1:0] commit_stream;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid      <= 1'b0;
      ar_stream     <= '0;
      beat          <= 1'b0;
      idle          <= '0;
      commit        <= 1'b0;
      commit_stream <= '0;
    end else begin
      ar_valid      <= key_ar_valid;
      ar_stream     <= key_ar_stream;
      beat          <= beat_valid;
      idle          <= idle_cause;
      commit        <= key_beat_valid;
      commit_stream <= key_beat_stream;
    end
  end

  // ==========================================================================
  // Open windows
  // ==========================================================================

  // Each stream counts the cycles and beats since its window opened that no
  // key beat has committed yet. These spans all end now, so a commit by one
  // stream shortens every longer span by its own length and clears the rest.
  logic [    STREAMS-1:0]                        counting;
  logic [    STREAMS-1:0][           31:0]       open_cycles;
  logic [    STREAMS-1:0][           31:0]       open_beats;
  logic [    STREAMS-1:0][IDLE_CAUSES-1:0][31:0] open_idle;
  logic [           31:0]                        commit_cycles;
  logic [           31:0]                        commit_beats;
  logic [IDLE_CAUSES-1:0][           31:0]       commit_idle;
  logic [   STREAM_W-1:0]                        commit_index;

  // A one-stream port reads its single entry with a constant index
  assign commit_index  = (STREAMS > 1) ? commit_stream : '0;
  assign commit_cycles = open_cycles[commit_index];
  assign commit_beats  = open_beats[commit_index];
  assign commit_idle   = open_idle[commit_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counting    <= '0;
      open_cycles <= '0;
      open_beats  <= '0;
      open_idle   <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        logic start;
        start = ar_valid && (ar_stream == STREAM_W'(s)) && !counting[s];
        if (job_start[s]) begin
          counting[s]    <= 1'b0;
          open_cycles[s] <= '0;
          open_beats[s]  <= '0;
          open_idle[s]   <= '0;
        end else if (start) begin
          counting[s]    <= 1'b1;
          open_cycles[s] <= commit ? '0 : 32'd1;
          open_beats[s]  <= commit ? '0 : 32'(beat);
          for (int cause = 0; cause < IDLE_CAUSES; cause++) begin
            open_idle[s][cause] <= commit ? '0 : 32'(idle[cause]);
          end
        end else if (counting[s]) begin
          if (commit && (commit_stream == STREAM_W'(s))) begin
            open_cycles[s] <= '0;
            open_beats[s]  <= '0;
            open_idle[s]   <= '0;
          end else if (commit) begin
            if (open_cycles[s] > commit_cycles) begin
              open_cycles[s] <= open_cycles[s] - commit_cycles;
              open_beats[s]  <= open_beats[s] - commit_beats;
              for (int cause = 0; cause < IDLE_CAUSES; cause++) begin
                open_idle[s][cause] <= open_idle[s][cause] - commit_idle[cause];
              end
            end else begin
              open_cycles[s] <= '0;
              open_beats[s]  <= '0;
              open_idle[s]   <= '0;
            end
          end else begin
            open_cycles[s] <= open_cycles[s] + 32'd1;
            open_beats[s]  <= open_beats[s] + 32'(beat);
            for (int cause = 0; cause < IDLE_CAUSES; cause++) begin
              open_idle[s][cause] <= open_idle[s][cause] + 32'(idle[cause]);
            end
          end
        end
        if (clear) begin
          open_cycles[s] <= '0;
          open_beats[s]  <= '0;
          open_idle[s]   <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Committed totals
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_cycles <= '0;
      key_beats  <= '0;
      key_idle   <= '0;
    end else begin
      if (clear) begin
        key_cycles <= '0;
        key_beats  <= '0;
        key_idle   <= '0;
      end else if (commit) begin
        key_cycles <= key_cycles + commit_cycles + 32'd1;
        key_beats  <= key_beats + commit_beats + 32'd1;
        for (int cause = 0; cause < IDLE_CAUSES; cause++) begin
          key_idle[cause] <= key_idle[cause] + commit_idle[cause] + 32'(idle[cause]);
        end
      end
    end
  end

endmodule
