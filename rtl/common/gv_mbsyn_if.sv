interface gv_mbsyn_if;
  import gv_pkg::*;

  // the consumer raises ready when it has finished reading the level buffer
  logic                           valid;
  logic                           ready;
  gv_mb_syntax_t                  syn;
  logic          [LevelAddrW-1:0] lvl_addr;
  logic          [    LevelW-1:0] lvl_data;

  modport src(output valid, input ready, output syn, input lvl_addr, output lvl_data);
  modport dst(input valid, output ready, input syn, output lvl_addr, input lvl_data);
  modport mon(input valid, input ready, input syn, input lvl_addr, input lvl_data);
endinterface
