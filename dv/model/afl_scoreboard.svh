// Expected memory image and the checks after each job

class afl_image;

  afl_axi_mem mem;
  afl_byte_map_t expected;
  int unsigned expected_writes[afl_addr_t];

  function new(afl_axi_mem mem);
    this.mem = mem;
    if (mem != null) mem.snapshot(expected);
  endfunction

  // Test stimulus goes to the memory model and the expectation alike
  function void poke(afl_addr_t address, bit [7:0] value);
    if (mem != null) mem.poke(address, value);
    expected[address] = value;
  endfunction

  function void fill_random(afl_addr_t base, longint unsigned size);
    for (longint unsigned i = 0; i < size; i++) poke(afl_addr_t'(base + i), 8'($urandom()));
  endfunction

  function bit [7:0] read(afl_addr_t address);
    if (expected.exists(address)) return expected[address];
    return afl_axi_mem::uninit_byte(address);
  endfunction

endclass

class afl_scoreboard;

  afl_image image;
  afl_ref_model model;
  int unsigned jobs_checked = 0;
  int unsigned max_report = 20;

  function new(afl_axi_mem mem);
    image = new(mem);
    model = new();
  endfunction

  // Output bytes of a job as the model predicts them
  function void predict(afl_job job, ref afl_byte_map_t written);
    written.delete();
    model.run(job, image, written);
  endfunction

  // A completed job writes each of its bytes exactly once
  function void expect_job(afl_job job);
    afl_byte_map_t written;
    afl_addr_t address;
    predict(job, written);
    if (written.first(address)) begin
      do begin
        image.expected[address] = written[address];
        if (image.expected_writes.exists(address)) image.expected_writes[address]++;
        else image.expected_writes[address] = 1;
      end while (written.next(
          address
      ));
    end
  endfunction

  // A job cut short by abort, reset or a bus error leaves its target
  // undefined. We still require each byte to be written at most once and
  // bytes not written to keep their value; with check_values a written byte
  // must also hold the model's value.
  function void expect_partial(afl_job job, bit check_values);
    afl_byte_map_t written;
    afl_addr_t address;
    int unsigned count;
    int unsigned bytes_seen = 0;
    predict(job, written);
    if (written.first(address)) begin
      do begin
        count = image.mem.write_count(address) -
            (image.expected_writes.exists(address) ? image.expected_writes[address] : 0);
        if (count == 0) continue;
        bytes_seen++;
        image.expected[address] = check_values ? written[address] : image.mem.peek(address);
        if (image.expected_writes.exists(address)) image.expected_writes[address]++;
        else image.expected_writes[address] = 1;
      end while (written.next(
          address
      ));
    end
    afl_log::info(
        "scoreboard", $sformatf(
        "%s: %0d of %0d output bytes written before it ended", job.name, bytes_seen, written.size()
        ));
  endfunction

  // Differences between memory and expectation, write counts included
  function int unsigned compare(string tag);
    afl_region everywhere[$];
    int unsigned failures = afl_mem_compare::compare(
        image.mem, image.expected, everywhere, max_report, tag
    );
    afl_addr_t address;
    int unsigned count;
    int unsigned count_failures = 0;

    if (image.expected_writes.first(address)) begin
      do begin
        count = image.mem.write_count(address);
        if (count != image.expected_writes[address]) begin
          count_failures++;
          if (count_failures <= max_report)
            afl_log::info(tag, $sformatf(
                          "0x%010h written %0d times, expected %0d",
                          address,
                          count,
                          image.expected_writes[address]
                          ));
        end
      end while (image.expected_writes.next(
          address
      ));
    end
    if (image.mem.write_counts.first(address)) begin
      do begin
        if (!image.expected_writes.exists(address)) begin
          count_failures++;
          if (count_failures <= max_report)
            afl_log::info(tag, $sformatf(
                          "0x%010h written %0d times, expected never",
                          address,
                          image.mem.write_counts[address]
                          ));
        end
      end while (image.mem.write_counts.next(
          address
      ));
    end
    return failures + count_failures;
  endfunction

  // Fails the test on any difference, then starts a new write count
  function void check(string tag);
    int unsigned failures = compare(tag);
    jobs_checked++;
    if (failures != 0)
      afl_log::error(tag, $sformatf(
                     "%0d bytes differ from the model in value or write count", failures));
    else afl_log::info(tag, "memory image and write counts match the model");
    restart_counts();
  endfunction

  function void restart_counts();
    image.mem.clear_write_counts();
    image.expected_writes.delete();
  endfunction

endclass
