module fsn_bin_sequence
  import fsn_bin_pkg::*;
#(
    parameter int unsigned Lines = 64,
    parameter int unsigned TailEntries = 1024,
    localparam int unsigned LineWidth = $clog2(Lines),
    localparam int unsigned TailWidth = $clog2(TailEntries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic start_i,
    input logic init_done_i,
    input logic drained_i,

    input logic visit_valid_i,
    input logic [1:0] visit_kind_i,
    input logic visit_failed_i,
    input logic line_hit_i,
    input logic merge_last_i,
    input logic line_full_i,
    input logic have_segment_i,
    input logic segment_failed_i,
    input logic decide_stall_i,
    input logic decide_need_segment_i,
    input logic merge_valid_i,
    input logic merge_in_line_i,
    input logic merge_blocks_visit_i,
    input logic queue_room_i,
    input logic queue_empty_i,
    input logic writer_busy_i,
    input logic read_queue_valid_i,
    input logic reads_pending_i,
    input logic line_close_i,
    input logic tail_scan_valid_i,
    input logic pbm_flushed_i,

    output tile_state_e state_o,
    output logic fresh_o,
    output logic overflow_mode_o,
    output logic done_o,
    output logic overflow_o,
    output logic [TailWidth-1:0] scan_o,
    output logic [LineWidth-1:0] line_scan_o
);

  localparam logic [1:0] VisitTile = 2'd0;
  localparam logic [1:0] VisitPassEnd = 2'd1;
  localparam logic [1:0] VisitSkip = 2'd3;

  tile_state_e state_q;
  tile_state_e return_q;
  logic overflow_mode_q;
  logic done_q;
  logic overflow_q;
  logic [TailWidth-1:0] scan_q;
  logic [LineWidth-1:0] line_scan_q;
  logic fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_INIT;
      return_q <= S_IDLE;
      overflow_mode_q <= 1'b0;
      done_q <= 1'b0;
      overflow_q <= 1'b0;
      scan_q <= '0;
      line_scan_q <= '0;
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= 1'b0;

      case (state_q)
        S_INIT: begin
          if (init_done_i) begin
            state_q <= S_IDLE;
          end
        end

        S_IDLE: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (merge_valid_i && !merge_in_line_i) begin
            state_q  <= S_MERGE_LOOK;
            return_q <= S_IDLE;
          end else if (visit_valid_i && !merge_blocks_visit_i) begin
            case (visit_kind_i)
              VisitTile: begin
                if (visit_failed_i) begin
                  overflow_mode_q <= 1'b1;
                  state_q <= S_FLUSH_MERGES;
                end else if (!line_hit_i) begin
                  state_q <= S_DECIDE;
                  fresh_q <= 1'b1;
                end else if (!merge_last_i && line_full_i && !have_segment_i && segment_failed_i) begin
                  overflow_mode_q <= 1'b1;
                  state_q <= S_FLUSH_MERGES;
                end
              end
              VisitPassEnd: begin
                overflow_mode_q <= 1'b0;
                state_q <= S_FLUSH_MERGES;
              end
              VisitSkip: ;
              default: begin
                overflow_mode_q <= 1'b1;
                state_q <= S_FLUSH_MERGES;
              end
            endcase
          end
        end

        S_DECIDE: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (decide_stall_i) begin
            state_q <= S_IDLE;
          end else if (decide_need_segment_i && !have_segment_i) begin
            if (segment_failed_i) begin
              overflow_mode_q <= 1'b1;
              state_q <= S_FLUSH_MERGES;
            end
          end else begin
            state_q <= S_IDLE;
          end
        end

        S_MERGE_LOOK: begin
          state_q <= S_MERGE_WRITE;
        end

        S_MERGE_WRITE: begin
          if (queue_room_i) begin
            state_q <= return_q == S_FLUSH_MERGES ? S_FLUSH_MERGES : S_IDLE;
          end
        end

        S_FLUSH_MERGES: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (merge_valid_i && !merge_in_line_i) begin
            state_q  <= S_MERGE_LOOK;
            return_q <= S_FLUSH_MERGES;
          end else if (!read_queue_valid_i && !reads_pending_i) begin
            state_q <= S_FLUSH_LINES;
            line_scan_q <= '0;
          end
        end

        S_FLUSH_LINES: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (line_close_i) begin
            line_scan_q <= line_scan_q + 1'b1;
            if (line_scan_q == LineWidth'(Lines - 1)) begin
              state_q <= S_FLUSH_READ;
              scan_q  <= '0;
            end
          end
        end

        S_FLUSH_READ: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (tail_scan_valid_i) begin
            state_q <= S_FLUSH_HEADER;
          end else begin
            scan_q <= scan_q + 1'b1;
            if (scan_q == TailWidth'(TailEntries - 1)) begin
              state_q <= S_FLUSH_PBM;
            end
          end
        end

        S_FLUSH_HEADER: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (queue_room_i) begin
            scan_q  <= scan_q + 1'b1;
            state_q <= (scan_q == TailWidth'(TailEntries - 1)) ? S_FLUSH_PBM : S_FLUSH_READ;
          end
        end

        S_FLUSH_PBM: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (pbm_flushed_i) begin
            state_q <= S_FLUSH_WAIT;
          end
        end

        S_FLUSH_WAIT: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (queue_empty_i && !writer_busy_i) begin
            state_q <= S_DONE;
            done_q <= !overflow_mode_q;
            overflow_q <= overflow_mode_q;
          end
        end

        S_DONE: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (start_i || (visit_valid_i && !overflow_q)) begin
            done_q <= 1'b0;
            overflow_q <= 1'b0;
            overflow_mode_q <= 1'b0;
            state_q <= S_IDLE;
          end
        end

        default: begin
          done_q <= 1'b0;
          overflow_q <= 1'b0;
          overflow_mode_q <= 1'b0;
          if (!abort_i && drained_i) begin
            state_q <= S_INIT;
          end
        end
      endcase
    end
  end

  assign state_o = state_q;
  assign fresh_o = fresh_q;
  assign overflow_mode_o = overflow_mode_q;
  assign done_o = done_q;
  assign overflow_o = overflow_q;
  assign scan_o = scan_q;
  assign line_scan_o = line_scan_q;

endmodule
