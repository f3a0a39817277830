// Formal environment of gl_stq_fwd. With QUEUE_MODEL at 0 every input is free
// in every cycle. With QUEUE_MODEL at 1 the head and the wrap bits come from a
// model of the STQ's pointers, a store is ready only in a live slot, and a load
// in LS1 has its boundary at most a whole queue after the head. ENTRIES sets
// the ring size that gl_stq uses at a reduced size.
module gl_stq_fwd_env
  import gl_pkg::*;
  import gl_stq_pkg::*;
#(
    parameter bit QUEUE_MODEL = 1'b0,
    parameter int ENTRIES = STQ_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input stq_ptr_t i_head,
    input stq_vec_t i_entry_ready,
    input stq_vec_t i_entry_wrap,
    input page_dw_t i_entry_page_dw[STQ_DEPTH],
    input dc_tag_t i_entry_tag[STQ_DEPTH],
    input byte_mask_t i_entry_mask[STQ_DEPTH],
    input xlen_t i_entry_data[STQ_DEPTH],
    input stq_vec_t i_data_valid,
    input logic i_ls1_valid,
    input logic [PAGE_OFFSET_WIDTH-1:0] i_ls1_offset,
    input mem_size_e i_ls1_size,
    input stq_ptr_t i_ls1_stq_ptr,
    input logic i_ls2_valid,
    input dc_tag_t i_ls2_tag,
    input logic i_commit,
    input logic i_dispatch,
    input logic i_squash,
    input stq_ptr_t i_squash_tail
);

  localparam int POS_WIDTH = STQ_IDX_WIDTH + 2;

  stq_fwd_t ls3_fwd;
  stq_ptr_t head;
  stq_vec_t entry_wrap;

  gl_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  gl_stq_fwd #(
      .ENTRIES(ENTRIES)
  ) u_fwd (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_head(head),
      .i_entry_ready(i_entry_ready),
      .i_entry_wrap(entry_wrap),
      .i_entry_page_dw(i_entry_page_dw),
      .i_entry_tag(i_entry_tag),
      .i_entry_mask(i_entry_mask),
      .i_entry_data(i_entry_data),
      .i_data_valid(i_data_valid),
      .i_ls1_valid(i_ls1_valid),
      .i_ls1_offset(i_ls1_offset),
      .i_ls1_size(i_ls1_size),
      .i_ls1_stq_ptr(i_ls1_stq_ptr),
      .i_ls2_valid(i_ls2_valid),
      .i_ls2_tag(i_ls2_tag),
      .o_ls3_fwd(ls3_fwd)
  );

  if (!QUEUE_MODEL) begin : g_free
    assign head = i_head;
    assign entry_wrap = i_entry_wrap;
  end else begin : g_queue
    stq_ptr_t head_r;
    stq_ptr_t tail_r;
    stq_vec_t wrap_r;

    // Positions on the ring of both wrap halves, and distances from the head
    function automatic logic [POS_WIDTH-1:0] distance(input stq_ptr_t from, input stq_ptr_t to);
      logic [POS_WIDTH-1:0] from_pos;
      logic [POS_WIDTH-1:0] to_pos;
      from_pos = POS_WIDTH'(from.idx) + (from.wrap ? POS_WIDTH'(ENTRIES) : '0);
      to_pos   = POS_WIDTH'(to.idx) + (to.wrap ? POS_WIDTH'(ENTRIES) : '0);
      return (to_pos >= from_pos) ? (to_pos - from_pos) : (to_pos + POS_WIDTH'(2 * ENTRIES) - from_pos);
    endfunction

    logic [POS_WIDTH-1:0] count;
    logic commit_fire;
    logic dispatch_fire;
    stq_vec_t live;
    stq_vec_t wrap_expected;

    assign count = distance(head_r, tail_r);
    assign commit_fire = i_commit && (count != '0);
    assign dispatch_fire = i_dispatch && !i_squash && (count < POS_WIDTH'(ENTRIES));

    always_comb begin
      for (int entry = 0; entry < STQ_DEPTH; entry++) begin
        logic [POS_WIDTH-1:0] offset;
        offset = (STQ_IDX_WIDTH'(entry) >= head_r.idx) ?
            POS_WIDTH'(entry) - POS_WIDTH'(head_r.idx) :
            POS_WIDTH'(entry) + POS_WIDTH'(ENTRIES) - POS_WIDTH'(head_r.idx);
        live[entry] = (entry < ENTRIES) && (offset < count);
        wrap_expected[entry] = (STQ_IDX_WIDTH'(entry) >= head_r.idx) ? head_r.wrap : !head_r.wrap;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_r <= '0;
        tail_r <= '0;
      end else begin
        if (commit_fire) begin
          head_r <= stq_ptr_inc(head_r, ENTRIES);
        end
        if (i_squash) begin
          tail_r <= i_squash_tail;
        end else if (dispatch_fire) begin
          tail_r <= stq_ptr_inc(tail_r, ENTRIES);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (dispatch_fire && (tail_r.idx == STQ_IDX_WIDTH'(entry))) begin
          wrap_r[entry] <= tail_r.wrap;
        end
      end
    end

    // Legal load boundaries and flush tails
    logic [POS_WIDTH-1:0] boundary_distance;
    logic [POS_WIDTH-1:0] squash_distance;
    logic boundary_ok;
    logic squash_ok;

    assign boundary_distance = distance(head_r, i_ls1_stq_ptr);
    assign squash_distance = distance(head_r, i_squash_tail);
    assign boundary_ok = (i_ls1_stq_ptr.idx < STQ_IDX_WIDTH'(ENTRIES)) &&
        (boundary_distance <= POS_WIDTH'(ENTRIES));
    assign squash_ok = (i_squash_tail.idx < STQ_IDX_WIDTH'(ENTRIES)) &&
        (squash_distance <= count) && (squash_distance >= POS_WIDTH'(commit_fire));

    assign head = head_r;
    assign entry_wrap = wrap_r;

    always_comb begin
      if (i_rst_n) begin
        f_ready_live : assume ((i_entry_ready & ~live) == '0);
        f_boundary : assume (!i_ls1_valid || boundary_ok);
        f_squash_tail : assume (!i_squash || squash_ok);
        f_queue_pointers :
        assert ((head_r.idx < STQ_IDX_WIDTH'(ENTRIES)) &&
                (tail_r.idx < STQ_IDX_WIDTH'(ENTRIES)) && (count <= POS_WIDTH'(ENTRIES)));
        f_queue_wrap : assert (((wrap_r ^ wrap_expected) & live) == '0);
      end
    end
  end

endmodule
