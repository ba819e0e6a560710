// =============================================================================
// tb_driver_dpi.svh: DPI-C entry points of the register driver
// =============================================================================

  import "DPI-C" function void tb_driver_set(input string name, input int value);
  import "DPI-C" function void tb_driver_start(input int job);
  import "DPI-C" function int tb_driver_step(
    input int rdata,
    input int slverr,
    output int offset,
    output int value,
    output string name,
    output string text
  );

  localparam int REQUEST_DONE = 0;
  localparam int REQUEST_WRITE = 1;
  localparam int REQUEST_READ = 2;
  localparam int REQUEST_WAIT = 3;
  localparam int REQUEST_REPORT = 4;
  localparam int REQUEST_TEXT = 5;
  localparam int REQUEST_SYSTEM = 6;

  localparam int JOB_CONSTANTS = 0;
  localparam int JOB_RESET = 1;
  localparam int JOB_ELEMENT = 2;
  localparam int JOB_SYSTEM = 3;
