module cvy_sta_cnt_fv (
    clk,
    snap,
    op_update,
    op_accept,
    op_read,
    op_pick
);

  `include "cvy_defs.vh"

  localparam COUNT_W = 32;
  localparam WORD_W = 2 * COUNT_W;
  localparam TRACKED = 3;
  localparam PICK_W = 2;

  input wire clk;
  input wire snap;
  input wire op_update;
  input wire op_accept;
  input wire op_read;
  input wire [PICK_W-1:0] op_pick;

  `include "cvy_sta_track_fv.vh"

  wire init_done;
  wire swap;
  wire read_done;
  wire [COUNT_W-1:0] read_accept;
  wire [COUNT_W-1:0] read_drop;

  cvy_sta_cnt u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .csr_cnt_snap(snap),
      .count_valid_s8(op_update),
      .count_accept_s8(op_accept),
      .count_read_s8(op_read),
      .count_index_s8(op_index),
      .sta_cnt_swap(swap),
      .sta_cnt_rd_done(read_done),
      .sta_cnt_rd_accept(read_accept),
      .sta_cnt_rd_drop(read_drop)
  );

`ifdef FORMAL
  always @(*) begin
    assume (!(op_update || op_read) || init_done);
    // a counter read takes the slot of a commit
    assume (!(op_update && op_read));
  end
`endif

  // Live bank: a snapshot request swaps it one cycle later. An update
  // counts in the live bank, a read takes the other one.
  reg live = 1'b0;
  reg snap_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      live   <= 1'b0;
      snap_q <= 1'b0;
    end else begin
      snap_q <= snap;
      if (snap_q) begin
        live <= !live;
      end
    end
  end

  wire op_bank = op_read ? !live : live;

  // operation copies
  reg valid_s9;
  reg read_s9;
  reg accept_s9;
  reg bank_s9;
  reg [PICK_W-1:0] pick_s9;

  always @(posedge clk) begin
    valid_s9  <= rst_n && (op_update || op_read);
    read_s9   <= op_read;
    accept_s9 <= op_accept;
    bank_s9   <= op_bank;
    pick_s9   <= op_pick;
  end

  // one word per bank and tracked index, updated in operation order
  reg [WORD_W-1:0] shadow[0:2*TRACKED-1];
  wire [WORD_W-1:0] expected_s9 = shadow[{pick_s9, bank_s9}];
  reg [WORD_W-1:0] next_s9;

  always @(*) begin
    next_s9 = expected_s9;
    if (read_s9) begin
      next_s9 = {WORD_W{1'b0}};
    end else if (accept_s9) begin
      next_s9[0+:COUNT_W] = expected_s9[0+:COUNT_W] + 1'b1;
    end else begin
      next_s9[COUNT_W+:COUNT_W] = expected_s9[COUNT_W+:COUNT_W] + 1'b1;
    end
  end

  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < 2 * TRACKED; index = index + 1) begin
        shadow[index] <= {WORD_W{1'b0}};
      end
    end else if (valid_s9) begin
      shadow[{pick_s9, bank_s9}] <= next_s9;
    end
  end

  // expected read results
  reg valid_s10;
  reg read_s10;
  reg bank_s10;
  reg [PICK_W-1:0] pick_s10;
  reg [WORD_W-1:0] read_value_s10;
  reg read_s11;
  reg [WORD_W-1:0] read_value_s11;

  always @(posedge clk) begin
    valid_s10 <= rst_n && valid_s9;
    read_s10 <= rst_n && valid_s9 && read_s9;
    bank_s10 <= bank_s9;
    pick_s10 <= pick_s9;
    read_value_s10 <= expected_s9;
    read_s11 <= rst_n && read_s10;
    read_value_s11 <= read_value_s10;
  end

  // read value and ram words
  wire [WORD_W-1:0] current_s9 = u_dut.current_s9;
  wire [STATE_IDX_W-1:0] sweep_index = u_dut.u_count_bank.sweep_index;
  wire [WORD_W-1:0] stored[0:2*TRACKED-1];

  genvar slot;
  genvar bank;
  generate
    for (slot = 0; slot < TRACKED; slot = slot + 1) begin : g_slot
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        localparam WORD = 2 * slot + bank;
        assign stored[WORD] =
            u_dut.u_count_bank.g_bank[bank].u_count_ram.g_array.mem[track[slot*STATE_IDX_W+:STATE_IDX_W]];

`ifdef FORMAL
        // invariants for the induction
        always @(*) begin
          if (rst_n) begin
            p_zero_in_sweep : assert (init_done || shadow[WORD] == {WORD_W{1'b0}});
            p_swept :
            assert (init_done || sweep_index <= track[slot*STATE_IDX_W+:STATE_IDX_W] ||
                              stored[WORD] == {WORD_W{1'b0}});
            p_stored :
            assert (!init_done || (valid_s10 && pick_s10 == slot && bank_s10 == bank) ||
                              stored[WORD] == shadow[WORD]);
          end
        end
`endif
      end
    end
  endgenerate

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      p_read : assert (!valid_s9 || current_s9 == expected_s9);
      p_bank : assert (!valid_s9 || u_dut.u_count_bank.bank_s2 == bank_s9);
      p_result :
      assert (read_done == read_s11 &&
                  (!read_s11 || {read_drop, read_accept} == read_value_s11));

      // invariants for the induction
      p_live : assert (u_dut.live_bank == live && u_dut.snap_s8 == snap_q);
      p_sweep_end : assert (init_done ? sweep_index == NUM_STATE : sweep_index < NUM_STATE);
      p_idle_in_sweep : assert (init_done || (!valid_s9 && !valid_s10 && !read_s11));
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_read :
  assert property (valid_s9 |-> current_s9 == expected_s9);
  a_bank :
  assert property (valid_s9 |-> u_dut.u_count_bank.bank_s2 == bank_s9);
  a_result :
  assert property (read_done == read_s11 &&
                   (!read_s11 || {read_drop, read_accept} == read_value_s11));
`endif

endmodule
