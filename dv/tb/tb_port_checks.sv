module tb_port_checks
  import eel_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned NUM_THREADS = 4
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input imem_req_t                imem_req_i,
    input dmem_req_t [NumPorts-1:0] dmem_req_i,
    input dmem_rsp_t [NumPorts-1:0] dmem_rsp_i,
    input logic                     awvalid_i,
    input logic                     awready_i,
    input logic                     wvalid_i,
    input logic                     wready_i,
    input logic                     bvalid_i,
    input logic                     bready_i,
    input logic      [         1:0] bresp_i,
    input logic                     arvalid_i,
    input logic                     arready_i,
    input logic                     rvalid_i,
    input logic                     rready_i,
    input logic      [        31:0] rdata_i,
    input logic      [         1:0] rresp_i,
    input trace_t                   trace_i
);

  localparam logic [1:0] RespExOkay = 2'd1;

  function automatic bit aligned(dmem_req_t req);
    case (req.size)
      SZ_B: return 1'b1;
      SZ_H: return req.addr[0] == 1'b0;
      SZ_W: return req.addr[1:0] == 2'b00;
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit legal_dmem(dmem_req_t req);
    if (int'(req.tid) >= NUM_THREADS) return 0;
    if (!aligned(req)) return 0;
    if (req.lock && (req.we || req.unlock)) return 0;
    if (req.unlock && !req.we) return 0;
    if ((req.lock || req.unlock) && req.size == SZ_D) return 0;
    return 1;
  endfunction

  function automatic string dmem_text(dmem_req_t req);
    return $sformatf(
        "T%0d addr=%08h size=%0d we=%0d lock=%0d unlock=%0d",
        req.tid,
        req.addr,
        req.size,
        req.we,
        req.lock,
        req.unlock
    );
  endfunction

  // quiet during reset
  function automatic bit quiet(imem_req_t imem_req, dmem_req_t [NumPorts-1:0] dmem_req,
                               logic awready, logic wready, logic arready);
    return imem_req.valid === 1'b0 && dmem_req[0].valid === 1'b0 &&
        dmem_req[1].valid === 1'b0 && awready === 1'b0 && wready === 1'b0 && arready === 1'b0;
  endfunction

  reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> quiet(
      imem_req_i, dmem_req_i, awready_i, wready_i, arready_i
  ))
  else
    tb_error($sformatf(
             "ports: during reset fetch=%0b data=%0b%0b awready=%0b wready=%0b arready=%0b",
             imem_req_i.valid,
             dmem_req_i[0].valid,
             dmem_req_i[1].valid,
             awready_i,
             wready_i,
             arready_i
             ));

  // reset is asserted between edges, so the outputs are also sampled mid-cycle
  reset_quiet_mid_cycle :
  assert property (@(negedge clk_i) !rst_ni |-> quiet(
      imem_req_i, dmem_req_i, awready_i, wready_i, arready_i
  ))
  else tb_error("ports: a request or an AXI ready is high in the middle of a reset cycle");

  // fetch requests
  imem_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(imem_req_i.valid))
  else tb_error("ports: fetch valid unknown");

  imem_fields_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) imem_req_i.valid |-> !$isunknown(
      {imem_req_i.tid, imem_req_i.addr}
  ))
  else tb_error("ports: fetch request fields unknown");

  imem_line_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   imem_req_i.valid |-> imem_req_i.addr[3:0] == 4'h0)
  else tb_error($sformatf("ports: fetch address %08h is not a line address", imem_req_i.addr));

  imem_thread_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   imem_req_i.valid |-> int'(imem_req_i.tid) < NUM_THREADS)
  else tb_error($sformatf("ports: fetch for thread %0d", imem_req_i.tid));

  // data requests
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    dmem_valid_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(dmem_req_i[p].valid))
    else tb_error($sformatf("ports: data port %0d valid unknown", p));

    dmem_fields_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dmem_req_i[p].valid |-> !$isunknown(
        {
          dmem_req_i[p].we,
          dmem_req_i[p].size,
          dmem_req_i[p].lock,
          dmem_req_i[p].unlock,
          dmem_req_i[p].tid,
          dmem_req_i[p].addr
        }
    ))
    else tb_error($sformatf("ports: data port %0d request fields unknown", p));

    dmem_wdata_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dmem_req_i[p].valid && dmem_req_i[p].we |-> !$isunknown(
        dmem_req_i[p].wdata
    ))
    else tb_error($sformatf("ports: data port %0d write data unknown", p));

    dmem_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dmem_req_i[p].valid |-> legal_dmem(
        dmem_req_i[p]
    ))
    else
      tb_error($sformatf("ports: data port %0d illegal request %s", p, dmem_text(dmem_req_i[p])));
  end

  dmem_one_thread :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dmem_req_i[0].valid && dmem_req_i[1].valid |->
                   dmem_req_i[0].tid == dmem_req_i[1].tid)
  else
    tb_error($sformatf(
             "ports: data requests of threads %0d and %0d in one cycle",
             dmem_req_i[0].tid,
             dmem_req_i[1].tid
             ));

  dmem_memop_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dmem_req_i[0].valid && dmem_req_i[1].valid |->
                   !(dmem_req_i[0].lock || dmem_req_i[0].unlock ||
                     dmem_req_i[1].lock || dmem_req_i[1].unlock))
  else tb_error("ports: memop request beside another data request");

  // the memory answers exactly two cycles after each request
  for (genvar p = 0; p < NumPorts; p++) begin : g_rsp
    dmem_rsp_timing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dmem_req_i[p].valid |-> ##2 dmem_rsp_i[p].valid)
    else tb_error($sformatf("ports: data port %0d response missing", p));
  end

  // axi responses
  logic [31:0] aw_count_q;
  logic [31:0] w_count_q;
  logic [31:0] b_count_q;
  logic [31:0] ar_count_q;
  logic [31:0] r_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_count_q  <= '0;
      ar_count_q <= '0;
      r_count_q  <= '0;
    end else begin
      aw_count_q <= aw_count_q + 32'(awvalid_i && awready_i);
      w_count_q  <= w_count_q + 32'(wvalid_i && wready_i);
      b_count_q  <= b_count_q + 32'(bvalid_i && bready_i);
      ar_count_q <= ar_count_q + 32'(arvalid_i && arready_i);
      r_count_q  <= r_count_q + 32'(rvalid_i && rready_i);
    end
  end

  axi_handshakes_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {awready_i, wready_i, bvalid_i, arready_i, rvalid_i}
  ))
  else tb_error("ports: AXI ready or valid unknown");

  axi_b_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bvalid_i |-> b_count_q < aw_count_q && b_count_q < w_count_q)
  else tb_error("ports: AXI write response without a write");

  axi_r_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> r_count_q < ar_count_q)
  else tb_error("ports: AXI read response without a read");

  axi_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bvalid_i && !bready_i |=> bvalid_i && $stable(
      bresp_i
  ))
  else tb_error("ports: AXI write response dropped or changed before bready");

  axi_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rvalid_i && !rready_i |=> rvalid_i && $stable(
      rresp_i
  ) && $stable(
      rdata_i
  ))
  else tb_error("ports: AXI read response dropped or changed before rready");

  axi_bresp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bvalid_i |-> bresp_i != RespExOkay && !$isunknown(
      bresp_i
  ))
  else tb_error("ports: AXI write response EXOKAY or unknown");

  axi_rresp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rvalid_i |-> rresp_i != RespExOkay && !$isunknown(
      {rresp_i, rdata_i}
  ))
  else tb_error("ports: AXI read response EXOKAY or unknown");

  // trace
  trace_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(trace_i.valid))
  else tb_error("ports: trace valid unknown");

  trace_fields_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trace_i.valid |-> !$isunknown(
      {trace_i.tid, trace_i.pc, trace_i.next_pc, trace_i.exc}
  ))
  else tb_error("ports: trace record fields unknown");

endmodule
