module cvy_buf_free_chk (
    clk,
    rst_n,
    init_done,
    req_valid,
    req_ncell,
    list_push,
    list_cell,
    list_pop,
    list_popped,
    free_cell,
    free_count
);

  `include "cvy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic init_done;
  input logic req_valid;
  input logic [NCELL_W-1:0] req_ncell;
  input logic list_push;
  input logic [CELL_IDX_W-1:0] list_cell;
  input logic list_pop;
  input logic list_popped;
  input logic [CELL_IDX_W-1:0] free_cell;
  input logic [CELL_IDX_W:0] free_count;

  // shadow of the free list, one bit per cell, and its length
  logic [  NUM_CELL-1:0] on_list;
  logic [CELL_IDX_W+1:0] listed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_list <= '0;
      listed  <= '0;
    end else begin
      listed <= listed + list_push - list_pop;
      if (list_pop) begin
        on_list[free_cell] <= 1'b0;
      end
      if (list_push) begin
        on_list[list_cell] <= 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_double_free :
  assert property (list_push |-> !on_list[list_cell])
  else $error("cell %0d returned to the free list twice", list_cell);

  a_pop_listed :
  assert property (list_pop |-> on_list[free_cell])
  else $error("cell %0d handed out but not on the free list", free_cell);

  a_request_cells :
  assert property (req_valid |-> req_ncell != '0)
  else $error("free request without cells");

  a_count_range :
  assert property (free_count <= NUM_CELL)
  else $error("free count %0d above %0d", free_count, NUM_CELL);

  a_count_lag :
  assert property ({1'b0, free_count} == listed + list_popped)
  else $error("free count %0d, list holds %0d", free_count, listed);

  a_init_sticky :
  assert property (init_done |=> init_done)
  else $error("init done dropped");

endmodule

bind cvy_buf_free cvy_buf_free_chk u_cvy_buf_free_chk (.*);
