// Memory image and write-count checks against the memory model
class afl_mem_compare;

  static function bit in_regions(ref afl_region regions[$], afl_addr_t address);
    if (regions.size() == 0) return 1'b1;
    foreach (regions[i]) if (regions[i].contains(address)) return 1'b1;
    return 1'b0;
  endfunction

  // Compares every byte the model holds and every byte of `expected`,
  // limited to `regions` unless that list is empty. A byte missing from
  // either side reads as the model's value for unwritten memory, so build
  // `expected` from a snapshot taken before the job. Returns the number of
  // differing bytes and prints the first `max_report`.
  static function int unsigned compare(afl_axi_mem mem, ref afl_byte_map_t expected,
                                       ref afl_region regions[$], input int unsigned max_report = 20,
                                       input string tag = "compare");
    int unsigned differences = 0;
    afl_addr_t address;
    bit [7:0] want;
    bit [7:0] got;

    // bytes the model holds
    if (mem.mem.first(address) != 0) begin
      do begin
        if (in_regions(regions, address)) begin
          got = mem.mem[address];
          want = expected.exists(address) ? expected[address] : afl_axi_mem::uninit_byte(address);
          if (got != want) begin
            differences++;
            if (differences <= max_report)
              afl_log::info(tag, $sformatf("0x%010h: 0x%02h, expected 0x%02h", address, got, want));
          end
        end
      end while (mem.mem.next(address) != 0);
    end

    // expected bytes the model never held
    if (expected.first(address) != 0) begin
      do begin
        if (!mem.mem.exists(address) && in_regions(regions, address)) begin
          got = afl_axi_mem::uninit_byte(address);
          want = expected[address];
          if (got != want) begin
            differences++;
            if (differences <= max_report)
              afl_log::info(tag, $sformatf("0x%010h: never written, expected 0x%02h", address, want));
          end
        end
      end while (expected.next(address) != 0);
    end

    if (differences > max_report)
      afl_log::info(tag, $sformatf("%0d more differences not shown", differences - max_report));
    return differences;
  endfunction

  // Fails the test on any difference
  static function void check_image(afl_axi_mem mem, ref afl_byte_map_t expected, input string tag = "image");
    afl_region everywhere[$];
    int unsigned differences = compare(mem, expected, everywhere, 20, tag);
    if (differences != 0) afl_log::error(tag, $sformatf("%0d bytes differ from the expected image", differences));
    else afl_log::info(tag, "memory image matches");
  endfunction

  // Every byte of `written` must have been written exactly once since the
  // last clear_write_counts(), and no other byte at all.
  static function int unsigned check_writes(afl_axi_mem mem, ref afl_addr_set_t written,
                                            input int unsigned max_report = 20,
                                            input string tag = "writes");
    int unsigned failures = 0;
    afl_addr_t address;
    int unsigned count;

    if (written.first(address) != 0) begin
      do begin
        count = mem.write_count(address);
        if (count != 1) begin
          failures++;
          if (failures <= max_report)
            afl_log::info(tag, $sformatf("0x%010h written %0d times, expected once", address, count));
        end
      end while (written.next(address) != 0);
    end

    if (mem.write_counts.first(address) != 0) begin
      do begin
        if (!written.exists(address)) begin
          failures++;
          if (failures <= max_report)
            afl_log::info(tag, $sformatf("0x%010h written %0d times, expected never", address,
                                         mem.write_counts[address]));
        end
      end while (mem.write_counts.next(address) != 0);
    end

    if (failures > max_report) afl_log::info(tag, $sformatf("%0d more not shown", failures - max_report));
    if (failures != 0) afl_log::error(tag, $sformatf("%0d bytes not written exactly once as expected", failures));
    return failures;
  endfunction

  // The same with the expected bytes given as whole regions
  static function int unsigned check_writes_in_regions(afl_axi_mem mem, ref afl_region regions[$],
                                                       input int unsigned max_report = 20,
                                                       input string tag = "writes");
    afl_addr_set_t written;
    foreach (regions[i])
      for (longint unsigned offset = 0; offset < regions[i].size; offset++)
        written[afl_addr_t'(regions[i].base + offset)] = 1'b1;
    return check_writes(mem, written, max_report, tag);
  endfunction

endclass
