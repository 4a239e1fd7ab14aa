// =============================================================================
// bconv_trace.sv : stage counters and block events of the conversion array
// =============================================================================

module bconv_trace #(
    parameter int unsigned EVENTS = 64
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       busy_i,
    input logic       front_valid_i,
    input logic       first_read_i,
    input logic       read_candidate_i,
    input logic       choose_read_i,
    input logic       read_granted_i,
    input logic       read_last_i,
    input logic [3:0] full_i,
    input logic       issue_i,
    input logic       target_start_i,
    input logic       block_start_i,
    input logic       row_wait_i,
    input logic       write_granted_i
);

  // ---------------------------------------------------------------------------
  // Stage counters
  // ---------------------------------------------------------------------------

  // cycles while the array is busy
  int unsigned busy_cycles;
  int unsigned term_cycles;
  int unsigned term_fill_wait;
  int unsigned term_row_wait;
  int unsigned claim_wait;
  int unsigned read_wait;
  int unsigned reads;
  int unsigned writes;

  logic [3:0] full_q;
  logic       filled;

  assign filled = (full_i & ~full_q) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_cycles    <= 0;
      term_cycles    <= 0;
      term_fill_wait <= 0;
      term_row_wait  <= 0;
      claim_wait     <= 0;
      read_wait      <= 0;
      reads          <= 0;
      writes         <= 0;
      full_q         <= '0;
    end else begin
      full_q <= full_i;
      if (busy_i) begin
        busy_cycles <= busy_cycles + 1;
        if (issue_i) begin
          term_cycles <= term_cycles + 1;
        end else if (row_wait_i) begin
          term_row_wait <= term_row_wait + 1;
        end else begin
          term_fill_wait <= term_fill_wait + 1;
        end
      end
      if (front_valid_i && first_read_i && !read_candidate_i) begin
        claim_wait <= claim_wait + 1;
      end
      if (read_candidate_i && !choose_read_i) begin
        read_wait <= read_wait + 1;
      end
      if (read_granted_i) begin
        reads <= reads + 1;
      end
      if (write_granted_i) begin
        writes <= writes + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block events
  // ---------------------------------------------------------------------------

  // Cycle of each event of block n in entry n mod EVENTS: the claim (first
  // read chosen), the grant of its last read, the buffer filled, its first
  // term and its release (first term of the next block or idle).
  int unsigned cycle;
  int unsigned claim_count;
  int unsigned last_read_count;
  int unsigned fill_count;
  int unsigned start_count;
  int unsigned claim_at      [EVENTS];
  int unsigned last_read_at  [EVENTS];
  int unsigned filled_at     [EVENTS];
  int unsigned start_at      [EVENTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle           <= 0;
      claim_count     <= 0;
      last_read_count <= 0;
      fill_count      <= 0;
      start_count     <= 0;
    end else begin
      cycle <= cycle + 1;
      if (choose_read_i && first_read_i) begin
        claim_at[claim_count%EVENTS] <= cycle;
        claim_count                  <= claim_count + 1;
      end
      if (read_granted_i && read_last_i) begin
        last_read_at[last_read_count%EVENTS] <= cycle;
        last_read_count                      <= last_read_count + 1;
      end
      if (filled) begin
        filled_at[fill_count%EVENTS] <= cycle;
        fill_count                   <= fill_count + 1;
      end
      if (issue_i && block_start_i) begin
        start_at[start_count%EVENTS] <= cycle;
        start_count                  <= start_count + 1;
      end
    end
  end

endmodule

bind rp_bconv_ctrl bconv_trace u_trace (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .busy_i          (busy_o),
    .front_valid_i   (front_valid_q),
    .first_read_i    (front_read_q == '0),
    .read_candidate_i(read_candidate && !read_granted),
    .choose_read_i   (choose_read),
    .read_granted_i  (read_granted),
    .read_last_i     (req_info_q.block_last),
    .full_i          (full),
    .issue_i         (issue),
    .target_start_i  (target_start),
    .block_start_i   (target_start && target == '0),
    .row_wait_i      (full[back_block] && target_start && !issue),
    .write_granted_i (granted && req_write_q)
);
