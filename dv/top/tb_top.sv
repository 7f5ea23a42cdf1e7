module tb_top;

  `include "cvy_defs.vh"

  logic clk;
  logic rst_n;
  logic [BEAT_W-1:0] eth0_rx_tdata;
  logic [KEEP_W-1:0] eth0_rx_tkeep;
  logic eth0_rx_tvalid;
  wire eth0_rx_tready;
  logic eth0_rx_tlast;
  logic eth0_rx_tuser;
  wire [BEAT_W-1:0] eth0_tx_tdata;
  wire [KEEP_W-1:0] eth0_tx_tkeep;
  wire eth0_tx_tvalid;
  logic eth0_tx_tready;
  wire eth0_tx_tlast;
  wire eth0_tx_tuser;
  logic [BEAT_W-1:0] eth1_rx_tdata;
  logic [KEEP_W-1:0] eth1_rx_tkeep;
  logic eth1_rx_tvalid;
  wire eth1_rx_tready;
  logic eth1_rx_tlast;
  logic eth1_rx_tuser;
  wire [BEAT_W-1:0] eth1_tx_tdata;
  wire [KEEP_W-1:0] eth1_tx_tkeep;
  wire eth1_tx_tvalid;
  logic eth1_tx_tready;
  wire eth1_tx_tlast;
  wire eth1_tx_tuser;
  logic [BEAT_W-1:0] eth2_rx_tdata;
  logic [KEEP_W-1:0] eth2_rx_tkeep;
  logic eth2_rx_tvalid;
  wire eth2_rx_tready;
  logic eth2_rx_tlast;
  logic eth2_rx_tuser;
  wire [BEAT_W-1:0] eth2_tx_tdata;
  wire [KEEP_W-1:0] eth2_tx_tkeep;
  wire eth2_tx_tvalid;
  logic eth2_tx_tready;
  wire eth2_tx_tlast;
  wire eth2_tx_tuser;
  logic [BEAT_W-1:0] eth3_rx_tdata;
  logic [KEEP_W-1:0] eth3_rx_tkeep;
  logic eth3_rx_tvalid;
  wire eth3_rx_tready;
  logic eth3_rx_tlast;
  logic eth3_rx_tuser;
  wire [BEAT_W-1:0] eth3_tx_tdata;
  wire [KEEP_W-1:0] eth3_tx_tkeep;
  wire eth3_tx_tvalid;
  logic eth3_tx_tready;
  wire eth3_tx_tlast;
  wire eth3_tx_tuser;
  logic [NUM_CAN-1:0] can_rx_valid;
  wire [NUM_CAN-1:0] can_rx_ready;
  logic [NUM_CAN*BEAT_W-1:0] can_rx_data;
  logic [NUM_CAN-1:0] can_rx_last;
  logic [NUM_CAN*CAN_ID_W-1:0] can_rx_id;
  logic [NUM_CAN-1:0] can_rx_ide;
  logic [NUM_CAN-1:0] can_rx_fdf;
  logic [NUM_CAN-1:0] can_rx_brs;
  logic [NUM_CAN-1:0] can_rx_esi;
  logic [NUM_CAN*DLC_W-1:0] can_rx_dlc;
  logic [NUM_CAN*TIME_W-1:0] can_rx_stamp;
  wire [NUM_CAN-1:0] can_tx_valid;
  logic [NUM_CAN-1:0] can_tx_ready;
  wire [NUM_CAN*BEAT_W-1:0] can_tx_data;
  wire [NUM_CAN-1:0] can_tx_last;
  wire [NUM_CAN-1:0] can_tx_error;
  wire [NUM_CAN*CAN_ID_W-1:0] can_tx_id;
  wire [NUM_CAN-1:0] can_tx_ide;
  wire [NUM_CAN-1:0] can_tx_fdf;
  wire [NUM_CAN-1:0] can_tx_brs;
  wire [NUM_CAN-1:0] can_tx_esi;
  wire [NUM_CAN*DLC_W-1:0] can_tx_dlc;
  logic time_step;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  wire apb_pready;
  wire [APB_DATA_W-1:0] apb_prdata;
  wire apb_pslverr;
  wire irq;
  logic [TIME_W-1:0] time_ns;
  logic [FRAC_W-1:0] time_frac;

  // time base: 1 2/3 ns for every cycle of 600 MHz, in nanoseconds and
  // 1/65536 ns; the test loads a new time to model a resynchronization
  localparam logic [FRAC_W-1:0] FracStep = 16'd43691;
  logic [FRAC_W:0] frac_sum;
  logic time_load;
  logic [TIME_W-1:0] time_load_ns;

  assign frac_sum = {1'b0, time_frac} + {1'b0, FracStep};

  initial begin
    time_ns   = '0;
    time_frac = '0;
  end

  always @(posedge clk) begin
    if (time_load) begin
      time_frac <= '0;
      time_ns   <= time_load_ns;
    end else begin
      time_frac <= frac_sum[FRAC_W-1:0];
      time_ns   <= time_ns + 64'd1 + {{(TIME_W - 1) {1'b0}}, frac_sum[FRAC_W]};
    end
  end

  cvy_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .eth0_rx_tdata(eth0_rx_tdata),
      .eth0_rx_tkeep(eth0_rx_tkeep),
      .eth0_rx_tvalid(eth0_rx_tvalid),
      .eth0_rx_tready(eth0_rx_tready),
      .eth0_rx_tlast(eth0_rx_tlast),
      .eth0_rx_tuser(eth0_rx_tuser),
      .eth0_tx_tdata(eth0_tx_tdata),
      .eth0_tx_tkeep(eth0_tx_tkeep),
      .eth0_tx_tvalid(eth0_tx_tvalid),
      .eth0_tx_tready(eth0_tx_tready),
      .eth0_tx_tlast(eth0_tx_tlast),
      .eth0_tx_tuser(eth0_tx_tuser),
      .eth1_rx_tdata(eth1_rx_tdata),
      .eth1_rx_tkeep(eth1_rx_tkeep),
      .eth1_rx_tvalid(eth1_rx_tvalid),
      .eth1_rx_tready(eth1_rx_tready),
      .eth1_rx_tlast(eth1_rx_tlast),
      .eth1_rx_tuser(eth1_rx_tuser),
      .eth1_tx_tdata(eth1_tx_tdata),
      .eth1_tx_tkeep(eth1_tx_tkeep),
      .eth1_tx_tvalid(eth1_tx_tvalid),
      .eth1_tx_tready(eth1_tx_tready),
      .eth1_tx_tlast(eth1_tx_tlast),
      .eth1_tx_tuser(eth1_tx_tuser),
      .eth2_rx_tdata(eth2_rx_tdata),
      .eth2_rx_tkeep(eth2_rx_tkeep),
      .eth2_rx_tvalid(eth2_rx_tvalid),
      .eth2_rx_tready(eth2_rx_tready),
      .eth2_rx_tlast(eth2_rx_tlast),
      .eth2_rx_tuser(eth2_rx_tuser),
      .eth2_tx_tdata(eth2_tx_tdata),
      .eth2_tx_tkeep(eth2_tx_tkeep),
      .eth2_tx_tvalid(eth2_tx_tvalid),
      .eth2_tx_tready(eth2_tx_tready),
      .eth2_tx_tlast(eth2_tx_tlast),
      .eth2_tx_tuser(eth2_tx_tuser),
      .eth3_rx_tdata(eth3_rx_tdata),
      .eth3_rx_tkeep(eth3_rx_tkeep),
      .eth3_rx_tvalid(eth3_rx_tvalid),
      .eth3_rx_tready(eth3_rx_tready),
      .eth3_rx_tlast(eth3_rx_tlast),
      .eth3_rx_tuser(eth3_rx_tuser),
      .eth3_tx_tdata(eth3_tx_tdata),
      .eth3_tx_tkeep(eth3_tx_tkeep),
      .eth3_tx_tvalid(eth3_tx_tvalid),
      .eth3_tx_tready(eth3_tx_tready),
      .eth3_tx_tlast(eth3_tx_tlast),
      .eth3_tx_tuser(eth3_tx_tuser),
      .can_rx_valid(can_rx_valid),
      .can_rx_ready(can_rx_ready),
      .can_rx_data(can_rx_data),
      .can_rx_last(can_rx_last),
      .can_rx_id(can_rx_id),
      .can_rx_ide(can_rx_ide),
      .can_rx_fdf(can_rx_fdf),
      .can_rx_brs(can_rx_brs),
      .can_rx_esi(can_rx_esi),
      .can_rx_dlc(can_rx_dlc),
      .can_rx_stamp(can_rx_stamp),
      .can_tx_valid(can_tx_valid),
      .can_tx_ready(can_tx_ready),
      .can_tx_data(can_tx_data),
      .can_tx_last(can_tx_last),
      .can_tx_error(can_tx_error),
      .can_tx_id(can_tx_id),
      .can_tx_ide(can_tx_ide),
      .can_tx_fdf(can_tx_fdf),
      .can_tx_brs(can_tx_brs),
      .can_tx_esi(can_tx_esi),
      .can_tx_dlc(can_tx_dlc),
      .time_ns(time_ns),
      .time_frac(time_frac),
      .time_step(time_step),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

endmodule
