// DTLB miss slots and the request port to the L2 TLB. A miss in LS2 joins the slot that is
// already walking its page or takes a free one, and each slot sends one request and waits for its
// response. The response is installed in the DTLB, or kept as a fault record of the page, and the
// waiters are woken once every access that missed before the install has parked. An SFENCE.VMA or
// satp change marks the walks in flight stale, and their responses then only wake.
module gl_agu_walk
  import gl_pkg::*;
  import gl_agu_pkg::*;
#(
    parameter int PORTS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // LS1 lookups of the fault records
    input vpn_t i_lookup_vpn[PORTS],
    output logic [PORTS-1:0] o_fault_hit,
    output logic [PORTS-1:0] o_fault_access,

    // LS2 misses
    input logic [PORTS-1:0] i_miss_valid,
    input vpn_t i_miss_vpn[PORTS],

    // SFENCE.VMA or satp change
    input logic i_invalidate,

    // Install into the DTLB
    output logic o_install_valid,
    output vpn_t o_install_vpn,
    output ppn_t o_install_ppn,
    output pte_level_e o_install_level,
    output logic [PTE_PERM_WIDTH-1:0] o_install_perm,

    // L2 TLB
    output logic o_ptw_req_valid,
    input logic i_ptw_req_ready,
    output logic [TLB_MISS_ID_WIDTH-1:0] o_ptw_req_id,
    output vpn_t o_ptw_req_vpn,
    input logic i_ptw_rsp_valid,
    input logic [TLB_MISS_ID_WIDTH-1:0] i_ptw_rsp_id,
    input logic i_ptw_rsp_page_fault,
    input logic i_ptw_rsp_access_fault,
    input ppn_t i_ptw_rsp_ppn,
    input pte_level_e i_ptw_rsp_level,
    input logic [PTE_PERM_WIDTH-1:0] i_ptw_rsp_perm,

    // Waiters may replay
    output logic o_wake
);

  localparam int SLOTS = TLB_MISS_SLOTS;

  // Send the wake in the third cycle after the install, because an access that misses in LS1
  // during the install parks in LS3 two cycles later
  localparam int WAKE_DELAY = 3;

  // Slots
  logic [SLOTS-1:0] busy_r;
  logic [SLOTS-1:0] busy_nxt;
  logic [SLOTS-1:0] pending_r;
  logic [SLOTS-1:0] pending_nxt;
  logic [SLOTS-1:0] stale_r;
  logic [SLOTS-1:0] stale_nxt;
  vpn_t vpn_r[SLOTS];

  // Fault records, one per slot
  logic [SLOTS-1:0] fault_valid_r;
  logic [SLOTS-1:0] fault_access_r;
  vpn_t fault_vpn_r[SLOTS];

  // Registered response, then the slot release
  logic release_valid_r;
  logic [TLB_MISS_ID_WIDTH-1:0] release_id_r;
  logic rsp_valid_r;
  logic rsp_install_r;
  logic [TLB_MISS_ID_WIDTH-1:0] rsp_id_r;
  vpn_t rsp_vpn_r;
  logic rsp_page_fault_r;
  logic rsp_access_fault_r;
  ppn_t rsp_ppn_r;
  pte_level_e rsp_level_r;
  logic [PTE_PERM_WIDTH-1:0] rsp_perm_r;

  // Request presentation
  logic present_r;
  logic [TLB_MISS_ID_WIDTH-1:0] present_id_r;

  logic [WAKE_DELAY-1:0] wake_r;

  // Fault records per LS1 lookup
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      o_fault_hit[p] = 1'b0;
      o_fault_access[p] = 1'b0;
      for (int k = 0; k < SLOTS; k++) begin
        if (fault_valid_r[k] && (fault_vpn_r[k] == i_lookup_vpn[p])) begin
          o_fault_hit[p] = 1'b1;
          o_fault_access[p] = fault_access_r[k];
        end
      end
    end
  end

  // Slot match per LS2 miss
  logic [PORTS-1:0] slot_hit;
  logic [PORTS-1:0] want;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      slot_hit[p] = 1'b0;
      for (int k = 0; k < SLOTS; k++) begin
        if (busy_r[k] && (vpn_r[k] == i_miss_vpn[p])) begin
          slot_hit[p] = 1'b1;
        end
      end
      want[p] = i_miss_valid[p] && !slot_hit[p];
    end
  end

  // Allocation in port order, merging misses to one page
  logic [SLOTS-1:0] alloc;
  vpn_t alloc_vpn[SLOTS];

  always_comb begin
    logic [SLOTS-1:0] free;
    free  = ~busy_r;
    alloc = '0;
    for (int k = 0; k < SLOTS; k++) begin
      alloc_vpn[k] = vpn_r[k];
    end
    for (int p = 0; p < PORTS; p++) begin
      logic merged;
      logic taken;
      merged = 1'b0;
      for (int q = 0; q < p; q++) begin
        if (want[q] && (i_miss_vpn[q] == i_miss_vpn[p])) begin
          merged = 1'b1;
        end
      end
      taken = 1'b0;
      for (int k = 0; k < SLOTS; k++) begin
        if (want[p] && !merged && !taken && free[k]) begin
          alloc[k] = 1'b1;
          alloc_vpn[k] = i_miss_vpn[p];
          free[k] = 1'b0;
          taken = 1'b1;
        end
      end
    end
  end

  // Request port
  logic [TLB_MISS_ID_WIDTH-1:0] first_pending;
  logic request_taken;

  always_comb begin
    first_pending = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (pending_r[k]) begin
        first_pending = TLB_MISS_ID_WIDTH'(unsigned'(k));
      end
    end
  end

  assign o_ptw_req_valid = |pending_r;
  assign o_ptw_req_id = present_r ? present_id_r : first_pending;
  assign o_ptw_req_vpn = vpn_r[o_ptw_req_id];
  assign request_taken = o_ptw_req_valid && i_ptw_req_ready;

  // Response handling, one cycle after arrival
  logic rsp_fault;
  logic record_fault;

  assign rsp_fault = rsp_page_fault_r || rsp_access_fault_r;
  assign record_fault = rsp_valid_r && rsp_fault && !stale_r[rsp_id_r] && !i_invalidate;
  assign o_install_valid = rsp_install_r;
  assign o_install_vpn = rsp_vpn_r;
  assign o_install_ppn = rsp_ppn_r;
  assign o_install_level = rsp_level_r;
  assign o_install_perm = rsp_perm_r;
  assign o_wake = wake_r[WAKE_DELAY-1];

  // Slot next state
  always_comb begin
    busy_nxt = busy_r | alloc;
    pending_nxt = pending_r | alloc;
    stale_nxt = stale_r;
    if (request_taken) begin
      pending_nxt[o_ptw_req_id] = 1'b0;
    end
    if (release_valid_r) begin
      busy_nxt[release_id_r] = 1'b0;
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (alloc[k]) begin
        stale_nxt[k] = 1'b0;
      end
      if (!busy_nxt[k]) begin
        stale_nxt[k] = 1'b0;
      end else if (i_invalidate) begin
        stale_nxt[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      pending_r <= '0;
      stale_r <= '0;
      fault_valid_r <= '0;
      rsp_valid_r <= 1'b0;
      rsp_install_r <= 1'b0;
      release_valid_r <= 1'b0;
      release_id_r <= '0;
      present_r <= 1'b0;
      present_id_r <= '0;
      wake_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      pending_r <= pending_nxt;
      stale_r <= stale_nxt;
      rsp_valid_r <= i_ptw_rsp_valid;
      release_valid_r <= rsp_valid_r;
      release_id_r <= rsp_id_r;
      rsp_install_r <= i_ptw_rsp_valid && !i_ptw_rsp_page_fault && !i_ptw_rsp_access_fault &&
          !stale_r[i_ptw_rsp_id] && !i_invalidate;
      present_r <= o_ptw_req_valid && !i_ptw_req_ready;
      present_id_r <= o_ptw_req_id;
      wake_r <= {wake_r[WAKE_DELAY-2:0], rsp_valid_r};
      if (i_invalidate) begin
        fault_valid_r <= '0;
      end else if (record_fault) begin
        fault_valid_r[rsp_id_r] <= 1'b1;
      end
    end
  end

  // Slot and response data
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      if (alloc[k]) begin
        vpn_r[k] <= alloc_vpn[k];
      end
    end
    if (record_fault) begin
      fault_vpn_r[rsp_id_r] <= rsp_vpn_r;
      fault_access_r[rsp_id_r] <= rsp_access_fault_r;
    end
    if (i_ptw_rsp_valid) begin
      rsp_id_r <= i_ptw_rsp_id;
      rsp_vpn_r <= vpn_r[i_ptw_rsp_id];
      rsp_page_fault_r <= i_ptw_rsp_page_fault;
      rsp_access_fault_r <= i_ptw_rsp_access_fault;
      rsp_ppn_r <= i_ptw_rsp_ppn;
      rsp_level_r <= i_ptw_rsp_level;
      rsp_perm_r <= i_ptw_rsp_perm;
    end
  end

`ifndef SYNTHESIS
  // Two live walks of one page
  logic twin_walk;

  always_comb begin
    twin_walk = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = i + 1; j < SLOTS; j++) begin
        if (busy_r[i] && busy_r[j] && !stale_r[i] && !stale_r[j] && (vpn_r[i] == vpn_r[j])) begin
          twin_walk = 1'b1;
        end
      end
    end
  end

  if (SLOTS != 2 ** TLB_MISS_ID_WIDTH) begin : g_slot_count
    $error("walk ids must cover exactly the miss slots");
  end

  // Outstanding requests
  int outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= 0;
    end else begin
      outstanding_r <= outstanding_r + int'(request_taken) - int'(i_ptw_rsp_valid);
    end
  end

  a_walks_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r >= 0 && outstanding_r <= SLOTS && !twin_walk);
  a_request_from_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ptw_req_valid |-> pending_r[o_ptw_req_id] && busy_r[o_ptw_req_id]);
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ptw_req_valid && !i_ptw_req_ready |=>
      o_ptw_req_valid && $stable(
      o_ptw_req_id
  ) && $stable(
      o_ptw_req_vpn
  ));
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ptw_rsp_valid |-> busy_r[i_ptw_rsp_id] && !pending_r[i_ptw_rsp_id] &&
      !(rsp_valid_r && (rsp_id_r == i_ptw_rsp_id)) &&
      !(release_valid_r && (release_id_r == i_ptw_rsp_id)));
  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc & busy_r) == '0);
`endif

endmodule
