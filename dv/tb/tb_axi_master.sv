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

  // the next transfer may answer OKAY or SLVERR, and last_resp keeps the answer
  bit okay_or_slverr = 0;
  logic [1:0] last_resp;

  // reads of ID in the background, started at random while a write of the caller is open
  localparam logic [AxiAddrW-1:0] RegId = 12'h000;
  int unsigned overlap_pct = 0;
  bit overlap_seen = 0;
  bit in_write = 0;
  bit background_busy = 0;

  // a second read or write presented while the first one's response is held back
  localparam logic [AxiAddrW-1:0] UnmappedWrite = 12'h200;
  int unsigned second_pct = 0;
  int unsigned second_reads = 0;
  int unsigned second_writes = 0;
  bit second_write_busy = 0;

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

  // Each task holds its ready until the valid, a reset or the timeout, and returns in the
  // cycle after the handshake.
  task automatic take_write_response();
    int unsigned waited = 0;

    bready_o <= 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!bvalid_i && rst_ni && waited <= Timeout);
    bready_o <= 1'b0;
  endtask

  task automatic take_read_data();
    int unsigned waited = 0;

    rready_o <= 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!rvalid_i && rst_ni && waited <= Timeout);
    rready_o <= 1'b0;
  endtask

  // address and data go out on their own random delays
  task automatic write(logic [AxiAddrW-1:0] addr, logic [31:0] data, logic [1:0] expect_resp,
                       logic [3:0] strb = 4'hf);
    int unsigned aw_delay = no_delay ? 0 : pick(0, 2);
    int unsigned w_delay = no_delay ? 0 : pick(0, 2);

    bit lenient = okay_or_slverr;

    no_delay = 0;
    okay_or_slverr = 0;
    if (!rst_ni) tb_error($sformatf("axi: write of %03h during reset", addr));
    while (second_write_busy) @(posedge clk_i);
    in_write = 1;
    write_open(addr, data, expect_resp, strb, aw_delay, w_delay, lenient);
    in_write = 0;
  endtask

  task automatic write_open(logic [AxiAddrW-1:0] addr, logic [31:0] data, logic [1:0] expect_resp,
                            logic [3:0] strb, int unsigned aw_delay, int unsigned w_delay,
                            bit lenient);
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

    if (second_pct != 0 && chance(second_pct)) begin
      write_with_second();
    end else begin
      repeat (pick(0, 2)) @(posedge clk_i);
      take_write_response();
    end
    if (!rst_ni) begin
      abort();
      return;
    end
    last_resp = bresp_i;
    if (!bvalid_i) begin
      tb_error($sformatf("axi: no write response for %03h", addr));
    end else if (lenient ? !(bresp_i inside {RespOkay, RespSlvErr}) : bresp_i !== expect_resp) begin
      tb_error($sformatf(
               "axi: write of %08h to %03h answered %s, expected %s",
               data,
               addr,
               resp_name(
                   bresp_i
               ),
               lenient ? "OKAY or SLVERR" : resp_name(
                   expect_resp
               )
               ));
    end
  endtask

  // A write of an unmapped address is presented at once, and the response of the first write
  // is left untaken for 1 to 4 cycles after it is valid. The slave must accept neither half of
  // the second write before that response is taken. The task returns in the cycle after the
  // response handshake, with the second write still open.
  task automatic write_with_second();
    int unsigned hold = pick(1, 4);
    int unsigned waited = 0;
    bit aw_done = 0;
    bit w_done = 0;
    bit held = 0;

    second_write_busy = 1;
    awvalid_o <= 1'b1;
    awaddr_o  <= UnmappedWrite;
    wvalid_o  <= 1'b1;
    wdata_o   <= 32'h5a5a_0200;
    wstrb_o   <= 4'hf;
    while (hold > 0 && rst_ni && waited <= Timeout) begin
      @(posedge clk_i);
      waited++;
      if (awvalid_o && awready_i) aw_done = 1;
      if (wvalid_o && wready_i) w_done = 1;
      if (aw_done) awvalid_o <= 1'b0;
      if (w_done) wvalid_o <= 1'b0;
      if (bvalid_i) begin
        hold--;
        held = 1;
      end
    end
    if (held) second_writes++;

    bready_o <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
      if (awvalid_o && awready_i) aw_done = 1;
      if (wvalid_o && wready_i) w_done = 1;
      if (aw_done) awvalid_o <= 1'b0;
      if (w_done) wvalid_o <= 1'b0;
    end while (!bvalid_i && rst_ni && waited <= Timeout);
    bready_o <= 1'b0;
    if (!rst_ni) begin
      second_write_busy = 0;
      return;
    end
    fork
      finish_second_write(aw_done, w_done);
    join_none
  endtask

  task automatic finish_second_write(bit aw_done, bit w_done);
    int unsigned waited = 0;

    while (!(aw_done && w_done) && rst_ni && waited <= Timeout) begin
      @(posedge clk_i);
      waited++;
      if (awvalid_o && awready_i) aw_done = 1;
      if (wvalid_o && wready_i) w_done = 1;
      if (aw_done) awvalid_o <= 1'b0;
      if (w_done) wvalid_o <= 1'b0;
    end
    if (rst_ni && !(aw_done && w_done)) tb_error("axi: second write not accepted");

    if (rst_ni && aw_done && w_done) begin
      take_write_response();
      if (rst_ni && !bvalid_i) begin
        tb_error("axi: no write response for the second write");
      end else if (rst_ni && bresp_i !== RespDecErr) begin
        tb_error({"axi: second write answered ", resp_name(bresp_i), ", expected DECERR"});
      end
    end
    if (!rst_ni) abort();
    second_write_busy = 0;
  endtask

  task automatic read(logic [AxiAddrW-1:0] addr, output logic [31:0] data,
                      input logic [1:0] expect_resp);
    int unsigned waited = 0;
    bit lenient = okay_or_slverr;

    okay_or_slverr = 0;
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

    if (second_pct != 0 && chance(second_pct)) begin
      read_with_second();
    end else begin
      take_read_data();
    end
    data = rdata_i;
    if (!rst_ni) begin
      abort();
      return;
    end
    last_resp = rresp_i;
    if (!rvalid_i) begin
      tb_error($sformatf("axi: no read response for %03h", addr));
    end else if (lenient ? !(rresp_i inside {RespOkay, RespSlvErr}) : rresp_i !== expect_resp) begin
      tb_error($sformatf(
               "axi: read of %03h answered %s, expected %s",
               addr,
               resp_name(
                   rresp_i
               ),
               lenient ? "OKAY or SLVERR" : resp_name(
                   expect_resp
               )
               ));
    end
  endtask

  // A read of ID is presented in the cycle after the first read is accepted, and the first
  // read's data is left untaken for 1 to 4 cycles after it is valid. The slave must not accept
  // the second read before that data is taken. The task returns in the cycle after the data
  // handshake, with the second read still open.
  task automatic read_with_second();
    int unsigned hold = pick(1, 4);
    int unsigned waited = 0;
    bit accepted = 0;
    bit held = 0;

    background_busy = 1;
    arvalid_o <= 1'b1;
    araddr_o  <= RegId;
    while (hold > 0 && rst_ni && waited <= Timeout) begin
      @(posedge clk_i);
      waited++;
      if (arvalid_o && arready_i) begin
        accepted = 1;
        arvalid_o <= 1'b0;
      end
      if (rvalid_i) begin
        hold--;
        held = 1;
      end
    end
    if (held) second_reads++;

    rready_o <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
      if (arvalid_o && arready_i) begin
        accepted = 1;
        arvalid_o <= 1'b0;
      end
    end while (!rvalid_i && rst_ni && waited <= Timeout);
    rready_o <= 1'b0;
    if (!rst_ni) begin
      background_busy = 0;
      return;
    end
    fork
      finish_second_read(accepted);
    join_none
  endtask

  task automatic finish_second_read(bit accepted);
    int unsigned waited = 0;

    while (!accepted && rst_ni && waited <= Timeout) begin
      @(posedge clk_i);
      waited++;
      if (arready_i) accepted = 1;
    end
    arvalid_o <= 1'b0;
    if (rst_ni && !accepted) tb_error("axi: second read of ID not accepted");

    if (rst_ni && accepted) begin
      take_read_data();
      if (rst_ni && !rvalid_i) begin
        tb_error("axi: no read response for the second read of ID");
      end else if (rst_ni && (rresp_i !== RespOkay || rdata_i !== CoreId)) begin
        tb_error($sformatf("axi: second read of ID answered %s %08h", resp_name(rresp_i), rdata_i));
      end
    end
    if (!rst_ni) abort();
    background_busy = 0;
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
      take_read_data();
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

  // Split transfers let the caller overlap the two directions. A send task presents one
  // transfer at once and returns in the cycle after it is accepted, and the take task of the
  // same direction collects the response, leaving it untaken for a number of cycles first.
  logic [AxiAddrW-1:0] split_write_addr;
  logic [AxiAddrW-1:0] split_read_addr;
  bit read_beside_b = 0;
  bit write_beside_r = 0;

  task automatic write_send(logic [AxiAddrW-1:0] addr, logic [31:0] data,
                            logic [3:0] strb = 4'hf);
    bit aw_done = 0;
    bit w_done = 0;
    int unsigned waited = 0;

    while (second_write_busy) @(posedge clk_i);
    split_write_addr = addr;
    write_beside_r = 0;
    awvalid_o <= 1'b1;
    awaddr_o  <= addr;
    wvalid_o  <= 1'b1;
    wdata_o   <= data;
    wstrb_o   <= strb;
    while (!(aw_done && w_done) && rst_ni && waited <= Timeout) begin
      @(posedge clk_i);
      waited++;
      if (awvalid_o && awready_i) aw_done = 1;
      if (wvalid_o && wready_i) w_done = 1;
      if (aw_done) awvalid_o <= 1'b0;
      if (w_done) wvalid_o <= 1'b0;
      if (aw_done && w_done) write_beside_r = rvalid_i;
    end
    if (!rst_ni) begin
      abort();
    end else if (!(aw_done && w_done)) begin
      tb_error($sformatf("axi: write of %03h not accepted", addr));
      awvalid_o <= 1'b0;
      wvalid_o  <= 1'b0;
    end
  endtask

  task automatic write_take(logic [1:0] expect_resp, int unsigned hold = 0);
    int unsigned held = 0;
    int unsigned waited = 0;

    while (held < hold && rst_ni && waited <= Timeout) begin
      @(posedge clk_i);
      waited++;
      if (bvalid_i) held++;
    end
    if (rst_ni) take_write_response();
    if (!rst_ni) begin
      abort();
      return;
    end
    last_resp = bresp_i;
    if (!bvalid_i) begin
      tb_error($sformatf("axi: no write response for %03h", split_write_addr));
    end else if (bresp_i !== expect_resp) begin
      tb_error($sformatf("axi: write to %03h answered %s, expected %s", split_write_addr,
                         resp_name(bresp_i), resp_name(expect_resp)));
    end
  endtask

  task automatic read_send(logic [AxiAddrW-1:0] addr);
    int unsigned waited = 0;

    while (background_busy) @(posedge clk_i);
    split_read_addr = addr;
    read_beside_b = 0;
    arvalid_o <= 1'b1;
    araddr_o  <= addr;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!arready_i && rst_ni && waited <= Timeout);
    arvalid_o <= 1'b0;
    read_beside_b = bvalid_i;
    if (!rst_ni) abort();
    else if (!arready_i) tb_error($sformatf("axi: read of %03h not accepted", addr));
  endtask

  task automatic read_take(output logic [31:0] data, input logic [1:0] expect_resp,
                           input int unsigned hold = 0);
    int unsigned held = 0;
    int unsigned waited = 0;

    while (held < hold && rst_ni && waited <= Timeout) begin
      @(posedge clk_i);
      waited++;
      if (rvalid_i) held++;
    end
    if (rst_ni) take_read_data();
    data = rdata_i;
    if (!rst_ni) begin
      abort();
      return;
    end
    last_resp = rresp_i;
    if (!rvalid_i) begin
      tb_error($sformatf("axi: no read response for %03h", split_read_addr));
    end else if (rresp_i !== expect_resp) begin
      tb_error($sformatf("axi: read of %03h answered %s, expected %s", split_read_addr,
                         resp_name(rresp_i), resp_name(expect_resp)));
    end
  endtask

  initial begin
    void'($value$plusargs("axi_overlap=%d", overlap_pct));
    void'($value$plusargs("axi_second=%d", second_pct));
    if (overlap_pct != 0) begin
      forever begin
        @(posedge clk_i);
        #1;
        if (rst_ni && in_write && !background_busy && chance(overlap_pct)) background_read();
      end
    end
  end

endmodule
