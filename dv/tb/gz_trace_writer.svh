// Observed trace writer

class gz_trace_writer;
  int fd;

  function void open(string path);
    fd = $fopen(path, "w");
    if (fd == 0) tb_error($sformatf("cannot write %s", path));
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction

  function void init(longint absolute_cycle);
    if (fd != 0) $fdisplay(fd, "INIT %0d", absolute_cycle);
  endfunction

  function void accept(int cycle, int venue, longint unsigned stamp, record_t record);
    if (fd != 0) $fdisplay(fd, "ACCEPT %0d %0d %0d %h", cycle, venue, stamp, record);
  endfunction

  function void egress(int cycle, beat_t beat);
    if (fd != 0) $fdisplay(fd, "EGRESS %0d %s", cycle, hex_beat(beat));
  endfunction

  function void write_done(int cycle, bit [11:0] address, bit [31:0] data, bit [1:0] resp);
    if (fd != 0) $fdisplay(fd, "WDONE %0d %h %h %s", cycle, address, data, resp_name(resp));
  endfunction

  // The read value belongs to the cycle its address was accepted, written last
  function void read_done(int cycle, bit [11:0] address, bit [31:0] data, bit [1:0] resp, int address_cycle);
    if (fd != 0) $fdisplay(fd, "RDONE %0d %h %h %s %0d", cycle, address, data, resp_name(resp), address_cycle);
  endfunction
endclass
