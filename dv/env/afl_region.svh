// Address ranges for guards, error injection and image compares
typedef enum bit [1:0] {
  AFL_ACCESS_NONE = 2'b00,
  AFL_ACCESS_READ = 2'b01,
  AFL_ACCESS_WRITE = 2'b10,
  AFL_ACCESS_RW = 2'b11
} afl_access_e;

class afl_region;

  string name;
  afl_addr_t base;
  longint unsigned size;
  afl_access_e access;
  bit [1:0] resp;

  function new(string name, afl_addr_t base, longint unsigned size,
               afl_access_e access = AFL_ACCESS_RW, bit [1:0] resp = AFL_RESP_OKAY);
    this.name = name;
    this.base = base;
    this.size = size;
    this.access = access;
    this.resp = resp;
  endfunction

  function bit contains(afl_addr_t address);
    return address >= base && longint'(address - base) < size;
  endfunction

  // Inclusive range [first, last]
  function bit overlaps(afl_addr_t first, afl_addr_t last);
    if (size == 0) return 1'b0;
    return first <= afl_addr_t'(base + size - 1) && last >= base;
  endfunction

  function afl_addr_t last_address();
    return afl_addr_t'(base + size - 1);
  endfunction

  function string sprint();
    return $sformatf("%s [0x%010h, 0x%010h]", name, base, last_address());
  endfunction

endclass

typedef afl_region afl_region_q[$];
