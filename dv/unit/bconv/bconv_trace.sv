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
    input logic       block_start_i,
    input logic       row_wait_i,
    input logic       write_granted_i,
    input logic       request_i,
    input logic       grant_i,
    input logic       accept_i,
    input logic [2:0] mode_i,
    input logic [6:0] count_i,
    input logic       done_i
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
  int unsigned grant_wait;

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
      grant_wait     <= 0;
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
      if (request_i && !grant_i) begin
        grant_wait <= grant_wait + 1;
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

  // ---------------------------------------------------------------------------
  // One line per pass
  // ---------------------------------------------------------------------------

  // Passes complete in order, so the counters at each done close the pass
  // that was handed over first among those still open.
  localparam int unsigned OPEN = 4;

  int unsigned accepted;
  int unsigned finished;
  int unsigned accept_at   [OPEN];
  int unsigned pass_mode   [OPEN];
  int unsigned pass_count  [OPEN];
  int unsigned last_done;
  int unsigned last_busy;
  int unsigned last_terms;
  int unsigned last_fill;
  int unsigned last_rows;
  int unsigned last_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted   <= 0;
      finished   <= 0;
      last_done  <= 0;
      last_busy  <= 0;
      last_terms <= 0;
      last_fill  <= 0;
      last_rows  <= 0;
      last_grant <= 0;
    end else begin
      if (accept_i) begin
        accept_at[accepted%OPEN]  <= cycle;
        pass_mode[accepted%OPEN]  <= 32'(mode_i);
        pass_count[accepted%OPEN] <= 32'(count_i);
        accepted                  <= accepted + 1;
      end
      if (done_i) begin
        $display("bconv pass %0d: mode %0d, sources %0d, taken at %0d, done at %0d (%0d cycles, %0d after the last done); since the last done busy %0d, terms %0d, terms waiting for a filled block %0d, for a result row %0d, requests waiting for a grant %0d",
                 finished, pass_mode[finished%OPEN], pass_count[finished%OPEN], accept_at[finished%OPEN], cycle,
                 cycle - accept_at[finished%OPEN], cycle - last_done, busy_cycles - last_busy,
                 term_cycles - last_terms, term_fill_wait - last_fill, term_row_wait - last_rows,
                 grant_wait - last_grant);
        finished   <= finished + 1;
        last_done  <= cycle;
        last_busy  <= busy_cycles;
        last_terms <= term_cycles;
        last_fill  <= term_fill_wait;
        last_rows  <= term_row_wait;
        last_grant <= grant_wait;
      end
    end
  end

endmodule

bind rp_bconv_ctrl bconv_trace u_trace (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .busy_i          (busy_o),
    .front_valid_i   (front_valid),
    .first_read_i    (read_info.first),
    .read_candidate_i(read_candidate && !read_granted),
    .choose_read_i   (choose_read),
    .read_granted_i  (read_granted),
    .read_last_i     (req_info_q.block_last),
    .full_i          (full),
    .issue_i         (issue),
    .block_start_i   (target_start && target == '0),
    .row_wait_i      (full[back_block[1:0]] && target_start && !issue),
    .write_granted_i (granted && req_write_q),
    .request_i       (spad_req_o.valid),
    .grant_i         (spad_rsp_i.gnt),
    .accept_i        (pass_valid_i && pass_ready_o),
    .mode_i          (pass_i.mode),
    .count_i         (pass_i.src_count),
    .done_i          (done_o.valid)
);
