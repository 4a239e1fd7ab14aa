// =============================================================================
// rp_cmd_sb.sv : scoreboard of the commands in flight
// =============================================================================

module rp_cmd_sb
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            cand_valid_i,
    input  rp_cmd_fp_t                      cand_fp_i,
    input  logic                            cand_convert_i,
    input  logic                            halt_i,
    input  logic                            job_ready_i,
    input  logic                            retire_empty_i,
    output logic                            issue_o,
    output logic       [      RP_CTX_W-1:0] issue_ctx_o,
    input  logic                            free_i,
    input  logic       [      RP_CTX_W-1:0] free_ctx_i,
    output logic                            src_pending_o,
    output logic       [        RP_CTX-1:0] issue_parents_o,
    output logic       [RP_CTX_COUNT_W-1:0] in_flight_o
);

  // ---------------------------------------------------------------------------
  // Conflict rules
  // ---------------------------------------------------------------------------

  // each rule looks at part of the footprints
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same(rp_cmd_href_t left, rp_cmd_href_t right);
    return left.valid && right.valid && (left.handle == right.handle);
  endfunction

  function automatic logic overlap(rp_cmd_rows_t left, rp_cmd_rows_t right);
    return left.valid && right.valid && (left.first < right.last) && (right.first < left.last);
  endfunction

  function automatic logic handles_conflict(rp_cmd_fp_t writer, rp_cmd_fp_t other);
    logic hit;
    hit = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      rp_cmd_href_t target;
      target = (slot == 0) ? writer.write_d : writer.write_s;
      hit |= same(
          target, other.read_a
      ) || same(
          target, other.read_b
      ) || same(
          target, other.write_d
      ) || same(
          target, other.write_s
      );
    end
    return hit;
  endfunction

  function automatic logic rows_conflict(rp_cmd_fp_t writer, rp_cmd_fp_t other);
    logic hit;
    hit = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      rp_cmd_rows_t target;
      target = (slot == 0) ? writer.rows_write : writer.rows_scratch;
      hit |= overlap(
          target, other.rows_write
      ) || overlap(
          target, other.rows_scratch
      ) || overlap(
          target, other.rows_a
      ) || overlap(
          target, other.rows_b
      );
    end
    return hit;
  endfunction

  // The parts of a footprint that the rules read. The transform bit is left
  // out, because passing reads it in the issue cycle.
  function automatic rp_cmd_fp_t rule_view(rp_cmd_fp_t fp);
    rp_cmd_fp_t view;
    view           = fp;
    view.transform = 1'b0;
    if (!fp.read_a.valid) view.read_a = '0;
    if (!fp.read_b.valid) view.read_b = '0;
    if (!fp.write_d.valid) view.write_d = '0;
    if (!fp.write_s.valid) view.write_s = '0;
    if (!fp.rows_write.valid) view.rows_write = '0;
    if (!fp.rows_scratch.valid) view.rows_scratch = '0;
    if (!fp.rows_a.valid) view.rows_a = '0;
    if (!fp.rows_b.valid) view.rows_b = '0;
    if (!fp.mem_read && !fp.mem_write) begin
      view.mem_first = '0;
      view.mem_last  = '0;
    end
    return view;
  endfunction

  function automatic logic conflict(rp_cmd_fp_t cand, rp_cmd_fp_t held);
    logic memory;
    logic sets;
    memory = ((cand.mem_write && (held.mem_read || held.mem_write)) ||
              (cand.mem_read && held.mem_write)) &&
             ({1'b0, cand.mem_first} < held.mem_last) && ({1'b0, held.mem_first} < cand.mem_last);
    sets = (cand.basis || held.basis) && ((cand.sets & held.sets) != '0);
    return cand.fence || held.fence || sets || memory || handles_conflict(
        cand, held
    ) || handles_conflict(
        held, cand
    ) || rows_conflict(
        cand, held
    ) || rows_conflict(
        held, cand
    );
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------

  logic       [        RP_CTX-1:0] busy_q;
  rp_cmd_fp_t [        RP_CTX-1:0] fp_q;
  logic       [        RP_CTX-1:0] conflict_q;
  logic       [        RP_CTX-1:0] writes_src_q;
  logic                            compared_q;
  rp_cmd_fp_t                      compared_fp_q;
  logic                            stable;
  logic       [      RP_CTX_W-1:0] alloc;
  logic                            alloc_found;
  logic       [RP_CTX_COUNT_W-1:0] count_q;

  // The comparison against all contexts is registered. A context that frees in
  // the meantime is masked by busy_q, and none is allocated but by this issue.
  // The decoder recomputes a waiting footprint every cycle, so a candidate
  // issues only while its footprint equals the one that was compared.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conflict_q <= '0;
      compared_q <= 1'b0;
    end else begin
      for (int ctx = 0; ctx < RP_CTX; ctx++) begin
        conflict_q[ctx] <= conflict(cand_fp_i, fp_q[ctx]);
      end
      compared_q <= cand_valid_i && !issue_o;
    end
  end

  // read only through compared_q and busy_q, which are reset
  always_ff @(posedge clk_i) begin
    compared_fp_q <= rule_view(cand_fp_i);
    for (int ctx = 0; ctx < RP_CTX; ctx++) begin
      writes_src_q[ctx] <= fp_q[ctx].transform && same(fp_q[ctx].write_d, cand_fp_i.read_a);
    end
  end

  // ---------------------------------------------------------------------------
  // Transforms behind transforms
  // ---------------------------------------------------------------------------

  // The transform engine keeps its scratchpad accesses in queue order and holds
  // back a load of rows that an earlier tile has not stored, so a transform
  // need not wait for the transforms it conflicts with. When one of them writes
  // its source, that writer's outcome becomes its poison. It then passes only
  // in place, so that a poisoned result lands on rows the writer also wrote,
  // and only behind a single such writer, whose outcome is final.
  logic [RP_CTX-1:0] held_transform;
  logic [RP_CTX-1:0] parents;
  logic [RP_CTX-1:0] passed;
  logic              in_place;
  logic              may_pass;

  always_comb begin
    for (int ctx = 0; ctx < RP_CTX; ctx++) begin
      held_transform[ctx] = fp_q[ctx].transform;
    end
  end

  assign parents = writes_src_q & busy_q;
  assign in_place = same(cand_fp_i.write_d, cand_fp_i.read_a);
  assign may_pass = cand_fp_i.transform &&
                    ((parents == '0) || (in_place && ((parents & (parents - 1'b1)) == '0)));
  assign passed = may_pass ? held_transform : '0;

  // Contexts free in any order. Only the first RP_CONV_CTX have constant
  // slots in the conversion array, so a command that runs there takes the
  // lowest free one of those, and any other command takes one of them only
  // when every context above is busy. A fence also waits until every earlier
  // command has retired.
  logic [RP_CTX_W-1:0] alloc_conv;
  logic [RP_CTX_W-1:0] alloc_other;
  logic                conv_free;
  logic                other_free;

  always_comb begin
    alloc_conv  = '0;
    alloc_other = '0;
    conv_free   = 1'b0;
    other_free  = 1'b0;
    for (int ctx = RP_CONV_CTX - 1; ctx >= 0; ctx--) begin
      if (!busy_q[ctx]) begin
        alloc_conv = RP_CTX_W'(ctx);
        conv_free  = 1'b1;
      end
    end
    for (int ctx = RP_CTX - 1; ctx >= int'(RP_CONV_CTX); ctx--) begin
      if (!busy_q[ctx]) begin
        alloc_other = RP_CTX_W'(ctx);
        other_free  = 1'b1;
      end
    end
    if (cand_convert_i || !other_free) begin
      alloc       = alloc_conv;
      alloc_found = conv_free;
    end else begin
      alloc       = alloc_other;
      alloc_found = 1'b1;
    end
  end

  assign stable = rule_view(cand_fp_i) == compared_fp_q;
  assign issue_o = compared_q && stable && cand_valid_i && ((conflict_q & busy_q & ~passed) == '0) &&
                   alloc_found && !(cand_fp_i.fence && !retire_empty_i) && !halt_i && job_ready_i;
  assign issue_ctx_o = alloc;
  assign src_pending_o = (parents != '0);
  assign issue_parents_o = parents;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      count_q <= '0;
    end else begin
      if (issue_o) begin
        busy_q[alloc] <= 1'b1;
      end
      if (free_i) begin
        busy_q[free_ctx_i] <= 1'b0;
      end
      count_q <= count_q + RP_CTX_COUNT_W'(issue_o) - RP_CTX_COUNT_W'(free_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_o) begin
      fp_q[alloc] <= cand_fp_i;
    end
  end

  assign in_flight_o = count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> busy_q[free_ctx_i]);
  alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o |-> !busy_q[alloc]);
  count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == RP_CTX_COUNT_W'($countones(
      busy_q
  )));
  convert_in_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_o && cand_convert_i) |-> (32'(alloc) < RP_CONV_CTX));
  fence_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_o && cand_fp_i.fence) |-> retire_empty_i && (busy_q == '0));
  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= RP_CTX);
  issued_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_o |-> ((conflict_q & busy_q & ~held_transform) == '0));
  passed_transforms_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_o && ((conflict_q & busy_q) != '0)) |-> cand_fp_i.transform);
  one_parent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o |-> $onehot0(parents));
  issue_as_compared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o |-> (compared_q && rule_view(
      cand_fp_i
  ) == compared_fp_q));

  // Reference hazard rules, written apart from the comparison above: a command
  // waits for an earlier one when either writes a handle, row or byte the
  // other uses, when either is a fence, or when a basis shares a set.
  // each rule looks at part of the footprints
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ref_same(rp_cmd_href_t left, rp_cmd_href_t right);
    return left.valid && right.valid && (left.handle == right.handle);
  endfunction

  function automatic logic ref_share(rp_cmd_rows_t left, rp_cmd_rows_t right);
    return left.valid && right.valid && (left.first < left.last) && (right.first < right.last) &&
        (left.first < right.last) && (right.first < left.last);
  endfunction

  function automatic logic ref_writes_into(rp_cmd_fp_t writer, rp_cmd_fp_t other);
    rp_cmd_href_t [1:0] handle_writes;
    rp_cmd_href_t [3:0] handle_uses;
    rp_cmd_rows_t [1:0] row_writes;
    rp_cmd_rows_t [3:0] row_uses;
    logic               hit;
    handle_writes = {writer.write_d, writer.write_s};
    handle_uses   = {other.read_a, other.read_b, other.write_d, other.write_s};
    row_writes    = {writer.rows_write, writer.rows_scratch};
    row_uses      = {other.rows_a, other.rows_b, other.rows_write, other.rows_scratch};
    hit           = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      for (int other_slot = 0; other_slot < 4; other_slot++) begin
        hit |= ref_same(handle_writes[slot], handle_uses[other_slot]);
        hit |= ref_share(row_writes[slot], row_uses[other_slot]);
      end
    end
    return hit;
  endfunction

  function automatic logic ref_memory(rp_cmd_fp_t left, rp_cmd_fp_t right);
    logic shared;
    shared = ({1'b0, left.mem_first} < left.mem_last) && ({1'b0, right.mem_first} < right.mem_last) &&
        ({1'b0, left.mem_first} < right.mem_last) && ({1'b0, right.mem_first} < left.mem_last);
    return shared && ((left.mem_write && (right.mem_read || right.mem_write)) ||
                      (right.mem_write && left.mem_read));
  endfunction

  function automatic logic ref_must_wait(rp_cmd_fp_t later, rp_cmd_fp_t earlier);
    return later.fence || earlier.fence ||
        ((later.basis || earlier.basis) && ((later.sets & earlier.sets) != '0)) ||
        ref_memory(later, earlier) || ref_writes_into(later, earlier) ||
        ref_writes_into(earlier, later);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A transform passes a conflicting transform, but for its source writer
  // only in place.
  logic [RP_CTX-1:0] ref_blocked;
  logic [RP_CTX-1:0] ref_parents;

  always_comb begin
    for (int ctx = 0; ctx < RP_CTX; ctx++) begin
      ref_parents[ctx] = busy_q[ctx] && fp_q[ctx].transform &&
          ref_same(fp_q[ctx].write_d, cand_fp_i.read_a);
      ref_blocked[ctx] = busy_q[ctx] && ref_must_wait(cand_fp_i, fp_q[ctx]) &&
          !(cand_fp_i.transform && fp_q[ctx].transform &&
            (!ref_parents[ctx] || ref_same(cand_fp_i.write_d, cand_fp_i.read_a)));
    end
  end

  issue_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o |-> (ref_blocked == '0));
  parents_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o |-> (parents == ref_parents));
  issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o |=> !issue_o);
`endif

endmodule
