// omr_pcap_writer: writes frames to a pcap file (nanosecond timestamps, link type Ethernet),
// flushed after every frame so that a run stopped by $fatal still leaves a readable file.
class omr_pcap_writer;
  string       path;
  int          fd;
  int unsigned n_frames;

  function new(string path);
    this.path = path;
    fd        = $fopen(path, "wb");
    if (fd == 0) begin
      omr_report::error("pcap", {"cannot open ", path});
      return;
    end
    put32(32'hA1B2_3C4D);  // nanosecond-resolution magic
    put16(16'd2);
    put16(16'd4);
    put32(0);
    put32(0);
    put32(32'd65535);
    put32(32'd1);  // LINKTYPE_ETHERNET
    $fflush(fd);
  endfunction

  protected function void put32(bit [31:0] v);
    $fwrite(fd, "%c%c%c%c", v[7:0], v[15:8], v[23:16], v[31:24]);
  endfunction

  protected function void put16(bit [15:0] v);
    $fwrite(fd, "%c%c", v[7:0], v[15:8]);
  endfunction

  function void write(omr_frame f);
    longint unsigned t_ns;
    if (fd == 0) return;
    t_ns = longint'(f.first_time / 1ns);
    put32(32'(t_ns / 1_000_000_000));
    put32(32'(t_ns % 1_000_000_000));
    put32(32'(f.data.size()));
    put32(32'(f.data.size()));
    foreach (f.data[i]) $fwrite(fd, "%c", f.data[i]);
    $fflush(fd);
    n_frames++;
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass
