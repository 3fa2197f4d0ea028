interface gv_picdone_if;
  import gv_pkg::*;

  logic                    valid;
  logic                    ready;
  logic      [ JobIdW-1:0] job_id;
  stream_e                 stream;
  status_e                 status;
  pic_type_e               pic_type;
  logic      [       31:0] bytes;
  logic      [       31:0] ring_start;
  logic      [       15:0] slices;
  logic      [MbAddrW-1:0] fillers;
  logic      [MbAddrW-1:0] committed_mbs;
  logic                    idr_next;

  modport src(
      output valid,
      input ready,
      output job_id,
      output stream,
      output status,
      output pic_type,
      output bytes,
      output ring_start,
      output slices,
      output fillers,
      output committed_mbs,
      output idr_next
  );

  modport dst(
      input valid,
      output ready,
      input job_id,
      input stream,
      input status,
      input pic_type,
      input bytes,
      input ring_start,
      input slices,
      input fillers,
      input committed_mbs,
      input idr_next
  );
endinterface
