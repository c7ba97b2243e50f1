// Table write bus from the front end's table loader
interface afl_tbl_wr_if (
    input logic clk
);
  import afl_pkg::*;

  logic                           valid;
  afl_table_e                     table_id;
  logic       [       SLOT_W-1:0] slot;
  logic                           header;  // index selects a header word, not an entry
  logic       [TABLE_INDEX_W-1:0] index;
  logic       [ TABLE_DATA_W-1:0] data;

  modport loader(input clk, output valid, table_id, slot, header, index, data);
  modport sink(input clk, valid, table_id, slot, header, index, data);
endinterface
