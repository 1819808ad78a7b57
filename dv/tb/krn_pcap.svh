// Classic libpcap writer, link type Ethernet, FCS omitted

class krn_pcap;
  int    fd;
  int    records;
  string path;

  function new(string path);
    this.path = path;
    fd = $fopen(path, "wb");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    // write the global header in little-endian order
    put32(32'hA1B2C3D4);
    put16(16'd2);
    put16(16'd4);
    put32(0);
    put32(0);
    put32(32'd65535);
    put32(32'd1);
  endfunction

  function void put8(byte unsigned value);
    $fwrite(fd, "%c", value);
  endfunction

  function void put16(int unsigned value);
    put8(byte'(value));
    put8(byte'(value >> 8));
  endfunction

  function void put32(int unsigned value);
    put16(value & 16'hFFFF);
    put16(value >> 16);
  endfunction

  // Time stamp from the cycle count at 3.125 ns per cycle
  function void write(byte unsigned data[$], longint cycle);
    longint nanoseconds = cycle * 3125 / 1000;
    put32(int'(nanoseconds / 1000000000));
    put32(int'((nanoseconds / 1000) % 1000000));
    put32(data.size());
    put32(data.size());
    foreach (data[i]) put8(data[i]);
    records++;
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass
