module tb_axi_master
  import eel_pkg::*;
  import tb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic                awvalid_o,
    input  logic                awready_i,
    output logic [AxiAddrW-1:0] awaddr_o,
    output logic                wvalid_o,
    input  logic                wready_i,
    output logic [        31:0] wdata_o,
    output logic [         3:0] wstrb_o,
    input  logic                bvalid_i,
    output logic                bready_o,
    input  logic [         1:0] bresp_i,
    output logic                arvalid_o,
    input  logic                arready_i,
    output logic [AxiAddrW-1:0] araddr_o,
    input  logic                rvalid_i,
    output logic                rready_o,
    input  logic [        31:0] rdata_i,
    input  logic [         1:0] rresp_i
);

  localparam logic [1:0] RespOkay = 2'd0;
  localparam logic [1:0] RespSlvErr = 2'd2;
  localparam logic [1:0] RespDecErr = 2'd3;

  // a transfer that has not completed after this many cycles has hung
  localparam int unsigned Timeout = 1000;

  // set when a reset cuts a transfer short, cleared by the caller
  bit aborted = 0;

  // the next transfer starts without a random delay
  bit no_delay = 0;

  // reads of ID in the background, started at random while a write of the caller is open
  localparam logic [AxiAddrW-1:0] RegId = 12'h000;
  int unsigned overlap_pct = 0;
  bit overlap_seen = 0;
  bit in_write = 0;
  bit background_busy = 0;

  initial begin
    awvalid_o = 1'b0;
    awaddr_o  = '0;
    wvalid_o  = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    bready_o  = 1'b0;
    arvalid_o = 1'b0;
    araddr_o  = '0;
    rready_o  = 1'b0;
  end

  function automatic string resp_name(logic [1:0] resp);
    case (resp)
      RespOkay: return "OKAY";
      RespSlvErr: return "SLVERR";
      RespDecErr: return "DECERR";
      default: return "EXOKAY";
    endcase
  endfunction

  function automatic void abort();
    awvalid_o <= 1'b0;
    wvalid_o  <= 1'b0;
    bready_o  <= 1'b0;
    arvalid_o <= 1'b0;
    rready_o  <= 1'b0;
    aborted = 1;
  endfunction

  // address and data go out on their own random delays
  task automatic write(logic [AxiAddrW-1:0] addr, logic [31:0] data, logic [1:0] expect_resp,
                       logic [3:0] strb = 4'hf);
    int unsigned aw_delay = no_delay ? 0 : pick(0, 2);
    int unsigned w_delay = no_delay ? 0 : pick(0, 2);

    no_delay = 0;
    if (!rst_ni) tb_error($sformatf("axi: write of %03h during reset", addr));
    in_write = 1;
    write_open(addr, data, expect_resp, strb, aw_delay, w_delay);
    in_write = 0;
  endtask

  task automatic write_open(logic [AxiAddrW-1:0] addr, logic [31:0] data, logic [1:0] expect_resp,
                            logic [3:0] strb, int unsigned aw_delay, int unsigned w_delay);
    bit aw_done = 0;
    bit w_done = 0;
    int unsigned waited = 0;

    while (!(aw_done && w_done)) begin
      if (!aw_done && waited >= aw_delay) begin
        awvalid_o <= 1'b1;
        awaddr_o  <= addr;
      end
      if (!w_done && waited >= w_delay) begin
        wvalid_o <= 1'b1;
        wdata_o  <= data;
        wstrb_o  <= strb;
      end
      @(posedge clk_i);
      if (!rst_ni) begin
        abort();
        return;
      end
      if (awvalid_o && awready_i) begin
        aw_done = 1;
        awvalid_o <= 1'b0;
      end
      if (wvalid_o && wready_i) begin
        w_done = 1;
        wvalid_o <= 1'b0;
      end
      waited++;
      if (waited > Timeout) begin
        tb_error($sformatf("axi: write of %03h not accepted", addr));
        awvalid_o <= 1'b0;
        wvalid_o  <= 1'b0;
        return;
      end
    end

    repeat (pick(0, 2)) @(posedge clk_i);
    bready_o <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!bvalid_i && rst_ni && waited <= Timeout);
    bready_o <= 1'b0;
    if (!rst_ni) begin
      abort();
      return;
    end
    if (!bvalid_i) begin
      tb_error($sformatf("axi: no write response for %03h", addr));
    end else if (bresp_i !== expect_resp) begin
      tb_error($sformatf(
               "axi: write of %08h to %03h answered %s, expected %s",
               data,
               addr,
               resp_name(
                   bresp_i
               ),
               resp_name(
                   expect_resp
               )
               ));
    end
  endtask

  task automatic read(logic [AxiAddrW-1:0] addr, output logic [31:0] data,
                      input logic [1:0] expect_resp);
    int unsigned waited = 0;

    if (!rst_ni) tb_error($sformatf("axi: read of %03h during reset", addr));
    while (background_busy) @(posedge clk_i);
    if (!no_delay) repeat (pick(0, 2)) @(posedge clk_i);
    no_delay  = 0;
    arvalid_o <= 1'b1;
    araddr_o  <= addr;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!arready_i && rst_ni && waited <= Timeout);
    arvalid_o <= 1'b0;
    if (!rst_ni) begin
      abort();
      data = 'x;
      return;
    end
    if (!arready_i) begin
      tb_error($sformatf("axi: read of %03h not accepted", addr));
      data = 'x;
      return;
    end

    rready_o <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!rvalid_i && rst_ni && waited <= Timeout);
    rready_o <= 1'b0;
    data = rdata_i;
    if (!rst_ni) begin
      abort();
      return;
    end
    if (!rvalid_i) begin
      tb_error($sformatf("axi: no read response for %03h", addr));
    end else if (rresp_i !== expect_resp) begin
      tb_error($sformatf(
               "axi: read of %03h answered %s, expected %s",
               addr,
               resp_name(
                   rresp_i
               ),
               resp_name(
                   expect_resp
               )
               ));
    end
  endtask

  task automatic background_read();
    int unsigned waited = 0;

    background_busy = 1;
    arvalid_o <= 1'b1;
    araddr_o  <= RegId;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!arready_i && rst_ni && waited <= Timeout);
    arvalid_o <= 1'b0;
    if (rst_ni && !arready_i) tb_error("axi: background read of ID not accepted");
    if (rst_ni && arready_i && in_write && !overlap_seen) begin
      overlap_seen = 1;
      $display("TB INFO axi read of ID accepted while a write was open");
    end

    if (rst_ni && arready_i) begin
      rready_o <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk_i);
        waited++;
      end while (!rvalid_i && rst_ni && waited <= Timeout);
      rready_o <= 1'b0;
      if (rst_ni && !rvalid_i) begin
        tb_error("axi: no read response for the background read of ID");
      end else if (rst_ni && (rresp_i !== RespOkay || rdata_i !== CoreId)) begin
        tb_error($sformatf(
                 "axi: background read of ID answered %s with %08h", resp_name(rresp_i), rdata_i));
      end
    end
    if (!rst_ni) begin
      arvalid_o <= 1'b0;
      rready_o  <= 1'b0;
    end
    background_busy = 0;
  endtask

  initial begin
    void'($value$plusargs("axi_overlap=%d", overlap_pct));
    if (overlap_pct != 0) begin
      forever begin
        @(posedge clk_i);
        #1;
        if (rst_ni && in_write && !background_busy && chance(overlap_pct)) background_read();
      end
    end
  end

endmodule
