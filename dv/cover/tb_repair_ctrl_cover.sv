// =============================================================================
// tb_repair_ctrl_cover.sv: repair controller results read by the tester
// =============================================================================

module tb_repair_ctrl_cover
  import zmb_repair_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        reg_read,
    input logic [ 7:0] reg_addr,
    input logic [31:0] reg_rdata
);

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------
  // A point counts when a test read it back, so it is taken from the register
  // port rather than from the controller's state.
  logic             result_read;
  logic             status_read;
  result_e          result;
  logic [CMD_W-1:0] command;

  assign result_read = rst_n && reg_read && reg_addr == REG_RESULT;
  assign status_read = rst_n && reg_read && reg_addr == REG_STATUS;
  assign result      = result_e'(reg_rdata[RESULT_W-1:0]);
  assign command     = reg_rdata[RESULT_W+:CMD_W];

  // ---------------------------------------------------------------------------
  // Results of each command
  // ---------------------------------------------------------------------------
  cover_ok_autoload :
  cover property (@(posedge clk) result_read && result == RES_OK && command == CMD_NONE);
  cover_ok_load :
  cover property (@(posedge clk) result_read && result == RES_OK && command == CMD_LOAD);
  cover_ok_program :
  cover property (@(posedge clk) result_read && result == RES_OK && command == CMD_PROGRAM);
  cover_ok_read_fuse :
  cover property (@(posedge clk) result_read && result == RES_OK && command == CMD_READ_FUSE);
  cover_ok_chain_access :
  cover property (@(posedge clk) result_read && result == RES_OK && command == CMD_CHAIN_ACCESS);
  cover_ok_chain_release :
  cover property (@(posedge clk) result_read && result == RES_OK && command == CMD_CHAIN_RELEASE);

  cover_fuse_not_blown :
  cover property (@(posedge clk) result_read && result == RES_FUSE_NOT_BLOWN);
  cover_fuse_unexpected :
  cover property (@(posedge clk) result_read && result == RES_FUSE_UNEXPECTED);
  cover_apply_failed :
  cover property (@(posedge clk) result_read && result == RES_APPLY_FAILED);
  cover_busy_timeout :
  cover property (@(posedge clk) result_read && result == RES_BUSY_TIMEOUT);

  // ---------------------------------------------------------------------------
  // Refusals
  // ---------------------------------------------------------------------------
  cover_refused_key :
  cover property (@(posedge clk) result_read && result == RES_REFUSED_KEY);
  cover_refused_not_loaded :
  cover property (@(posedge clk) result_read && result == RES_REFUSED_NOT_LOADED);
  cover_refused_dropped :
  cover property (@(posedge clk) result_read && result == RES_REFUSED_DROPPED);
  cover_refused_empty :
  cover property (@(posedge clk) result_read && result == RES_REFUSED_EMPTY);
  cover_refused_no_room :
  cover property (@(posedge clk) result_read && result == RES_REFUSED_NO_ROOM);
  cover_refused_chain_held :
  cover property (@(posedge clk) result_read && result == RES_REFUSED_CHAIN_HELD);
  cover_refused_unknown :
  cover property (@(posedge clk) result_read && result == RES_REFUSED_UNKNOWN);
  cover_refused_address :
  cover property (@(posedge clk) result_read && result == RES_REFUSED_ADDRESS);
  cover_cmd_refused :
  cover property (@(posedge clk) status_read && reg_rdata[ST_CMD_REFUSED]);

  // ---------------------------------------------------------------------------
  // Autoload outcomes
  // ---------------------------------------------------------------------------
  cover_fallback :
  cover property (@(posedge clk) status_read && reg_rdata[ST_FALLBACK] && !reg_rdata[ST_BUSY]);
  cover_apply_rerun :
  cover property (@(posedge clk) status_read && reg_rdata[ST_APPLY_RERUN] && !reg_rdata[ST_BUSY]);
  cover_list_full :
  cover property (@(posedge clk) status_read && reg_rdata[ST_LIST_FULL] && !reg_rdata[ST_BUSY]);

endmodule

bind zmb_repair_ctrl tb_repair_ctrl_cover u_ctrl_cover (
    .clk      (i_clk),
    .rst_n    (i_rst_n),
    .reg_read (i_reg_read),
    .reg_addr (i_reg_addr),
    .reg_rdata(o_reg_rdata)
);
