// Netlist of the top from unknown state: reset, known control outputs and register accesses.
module tb_gate;
  import chb_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned SettleCycles = 4;  // outputs may pass through flops behind the reset
  localparam int unsigned WatchCycles = 200;
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegIrqEnable = 16'h000C;
  localparam logic [15:0] RegUnmapped = 16'h0FF0;
  localparam logic [31:0] IdValue = 32'h4348_4201;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic watch = 1'b0;
  int errors = 0;

  logic host_rx_ready, host_tx_valid;
  logic [HostBits-1:0] host_tx_data;
  host_tx_seg_t [HostSegs-1:0] host_tx_seg;
  logic [NumPlanes-1:0] link_tx_valid, link_tx_start;
  logic [NumPlanes-1:0][BeatBits-1:0] link_tx_data;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic pready, pslverr, irq;
  logic [31:0] prdata;

  always #870 clk = ~clk;

  chb_fabric_adapter u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .adapter_id_i(8'd1),
    .host_rx_valid_i(1'b0),
    .host_rx_ready_o(host_rx_ready),
    .host_rx_data_i('0),
    .host_rx_seg_i('0),
    .host_tx_valid_o(host_tx_valid),
    .host_tx_ready_i(1'b1),
    .host_tx_data_o(host_tx_data),
    .host_tx_seg_o(host_tx_seg),
    .host_tx_pause_i('0),
    .link_tx_valid_o(link_tx_valid),
    .link_tx_start_o(link_tx_start),
    .link_tx_data_o(link_tx_data),
    .link_tx_ready_i('1),
    .link_rx_valid_i('0),
    .link_rx_start_i('0),
    .link_rx_data_i('0),
    .link_up_i('0),
    .link_xoff_i('0),
    .psel_i(psel),
    .penable_i(penable),
    .pwrite_i(pwrite),
    .paddr_i(paddr),
    .pwdata_i(pwdata),
    .pstrb_i(4'hF),
    .pprot_i(3'd0),
    .pready_o(pready),
    .prdata_o(prdata),
    .pslverr_o(pslverr),
    .irq_o(irq)
  );

  // CONTROL OUTPUTS
  always @(negedge clk) begin
    if (watch && $isunknown({host_rx_ready, host_tx_valid, link_tx_valid, link_tx_start,
                             pready, pslverr, irq})) begin
      errors++;
      $error("control output unknown: host_rx_ready=%b host_tx_valid=%b link_tx_valid=%b link_tx_start=%b pready=%b pslverr=%b irq=%b",
             host_rx_ready, host_tx_valid, link_tx_valid, link_tx_start, pready, pslverr, irq);
    end
  end

  // APB
  task automatic access(input logic write, input logic [15:0] address, input logic [31:0] data,
                        output logic [31:0] read_data, output logic error);
    @(posedge clk);
    psel <= 1'b1;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    read_data = prdata;
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic expect_read(input logic [15:0] address, input logic [31:0] value,
                             input logic error_value);
    logic [31:0] data;
    logic error;
    access(1'b0, address, '0, data, error);
    if (error !== error_value || (!error_value && data !== value)) begin
      errors++;
      $error("read of 0x%h gave 0x%h with pslverr %b, expected 0x%h with pslverr %b", address, data,
             error, value, error_value);
    end
  endtask

  task automatic expect_write(input logic [15:0] address, input logic [31:0] value,
                              input logic error_value);
    logic [31:0] data;
    logic error;
    access(1'b1, address, value, data, error);
    if (error !== error_value) begin
      errors++;
      $error("write of 0x%h gave pslverr %b, expected %b", address, error, error_value);
    end
  endtask

  // SEQUENCE
  initial begin
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (SettleCycles) @(posedge clk);
    watch = 1'b1;

    expect_read(RegId, IdValue, 1'b0);
    expect_read(RegIrqEnable, 32'h0, 1'b0);
    expect_write(RegIrqEnable, 32'h1, 1'b0);
    expect_read(RegIrqEnable, 32'h1, 1'b0);
    expect_write(RegIrqEnable, 32'h0, 1'b0);
    expect_write(RegId, 32'h0, 1'b1);
    expect_read(RegId, IdValue, 1'b0);
    expect_read(RegUnmapped, 32'h0, 1'b1);

    repeat (WatchCycles) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED errors=%0d", errors);
    $finish;
  end
endmodule
