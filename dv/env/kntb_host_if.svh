virtual class kntb_host_if;
  pure virtual function int port_number();

  // bytes written into this host's memory so far, as the host applied them
  pure virtual function bit memory_written(longint unsigned addr);

  pure virtual function byte unsigned memory_byte(longint unsigned addr);
endclass
