// Register header test shared by the top-level testbenches. The including module includes
// esn_tb_apb.svh first.

  import "DPI-C" function int esn_header_registers();
  import "DPI-C" function string esn_header_register(
    input int index,
    output int unsigned offset,
    output int unsigned reset,
    output int access,
    output int sensor_only
  );
  import "DPI-C" function int esn_header_fields();
  import "DPI-C" function string esn_header_field(
    input int index,
    output int unsigned offset,
    output int unsigned mask,
    output int sensor_only,
    output int others_zero
  );
  import "DPI-C" function int unsigned esn_header_value(input int which);

  // esn_header_value selectors
  localparam int HeaderIdRelease = 0;
  localparam int HeaderCtrlStart = 1;
  localparam int HeaderCtrlAbort = 2;
  localparam int HeaderStatusBusy = 3;
  localparam int HeaderStatusFlushing = 4;
  localparam int HeaderIrqAborted = 5;
  localparam int HeaderErrAborted = 6;
  localparam int HeaderIrqMemBits = 7;
  localparam int HeaderIrqSensorBits = 8;
  localparam int HeaderBinEnable = 9;
  localparam int HeaderBinSweeping = 10;
  localparam int HeaderIrqDone = 11;
  localparam int HeaderErrNone = 12;

  localparam int HeaderAccessRo = 0;

  // Offset of a register the header names
  function automatic int unsigned header_offset(input string wanted);
    int unsigned offset;
    int unsigned reset;
    int access;
    int sensor_only;
    for (int index = 0; index < esn_header_registers(); index++)
      if (esn_header_register(index, offset, reset, access, sensor_only) == wanted) return offset;
    tb_error($sformatf("the header names no register %s", wanted));
    return 32'hFFF;
  endfunction

  // Bits of a register that its header fields cover
  function automatic logic [31:0] header_register_bits(input int unsigned offset, input bit sensor);
    logic [31:0] bits = '0;
    int unsigned field_offset;
    int unsigned mask;
    int sensor_only;
    int others_zero;
    for (int index = 0; index < esn_header_fields(); index++) begin
      void'(esn_header_field(index, field_offset, mask, sensor_only, others_zero));
      if (field_offset == offset && (sensor || sensor_only == 0)) bits |= mask;
    end
    return bits;
  endfunction

  // Reset values of the header against the interface's table as the model holds it, and against
  // the values the top returned right after reset. Registers of the other top are skipped.
  function automatic void check_header_resets(input logic [31:0] after_reset[int unsigned], input bit sensor);
    string name;
    int unsigned offset;
    int unsigned reset;
    int access;
    int sensor_only;
    int mapped;
    logic [31:0] model_reset;
    for (int index = 0; index < esn_header_registers(); index++) begin
      name = esn_header_register(index, offset, reset, access, sensor_only);
      if (sensor_only != 0 && !sensor) continue;
      model_reset = esn_reset_reg(offset, mapped);
      if (mapped != 0 && model_reset != reset)
        tb_error($sformatf("%s (0x%03x): the header resets it to 0x%08x, the interface's table to 0x%08x", name, offset,
                           reset, model_reset));
      if (!after_reset.exists(offset))
        tb_error($sformatf("%s (0x%03x) was not read after reset", name, offset));
      else if (after_reset[offset] != reset)
        tb_error($sformatf("%s (0x%03x) reads 0x%08x after reset, the header gives 0x%08x", name, offset,
                           after_reset[offset], reset));
    end
  endfunction

  // Every register of include/esn_regs.h at its reset value, and every field of the read-write
  // registers at the position the header gives. The first read waits out the bitmap sweep of
  // esn_sensor, whose BIN_STATUS.SWEEPING is set during it.
  task automatic check_register_header(input bit sensor);
    string name;
    int unsigned offset;
    int unsigned reset;
    int access;
    int sensor_only;
    int others_zero;
    int unsigned mask;
    logic [31:0] value;
    logic [31:0] written;
    logic [31:0] bits;
    logic [31:0] irq_bits;
    bit slverr;
    int unsigned offsets[$];
    logic [31:0] after_reset[int unsigned];
    int unsigned checked = 0;

    repeat (160) @(posedge clk_i);
    for (int index = 0; index < esn_header_registers(); index++) begin
      name = esn_header_register(index, offset, reset, access, sensor_only);
      apb_access(1'b0, offset, '0, 4'h0, value, slverr);
      if (!after_reset.exists(offset)) after_reset[offset] = value;
      if (sensor_only != 0 && !sensor) begin
        if (!slverr || value != '0)
          tb_error($sformatf("%s (0x%03x) is mapped in esn_mem: pslverr %0d, reads 0x%08x", name, offset, slverr,
                             value));
      end else if (slverr || value != reset) begin
        tb_error($sformatf("%s (0x%03x) after reset: pslverr %0d, reads 0x%08x, the header and interface give 0x%08x",
                           name, offset, slverr, value, reset));
      end
      if (offset == 0 && value[7:0] != 8'(esn_header_value(HeaderIdRelease)))
        tb_error($sformatf("ID release byte 0x%02x, the header gives 0x%02x", value[7:0],
                           esn_header_value(HeaderIdRelease)));
      if (access == HeaderAccessRo && (sensor_only == 0 || sensor)) begin
        reg_write(offset, ~value);
        reg_expect(offset, value, '1, $sformatf("read-only %s after a write", name));
      end
      checked++;
    end
    check_header_resets(after_reset, sensor);

    // Each field alone, all ones, a random value and zero
    for (int index = 0; index < esn_header_fields(); index++) begin
      name = esn_header_field(index, offset, mask, sensor_only, others_zero);
      if (sensor_only != 0 && !sensor) continue;
      for (int step = 0; step < 3; step++) begin
        written = step == 0 ? mask : step == 1 ? ($urandom | 32'h10) & mask : '0;
        reg_write(offset, written);
        reg_read(offset, value);
        if (value != written)
          tb_error($sformatf("field %s at mask 0x%08x: wrote 0x%08x, reads 0x%08x", name, mask, written, value));
      end
      checked++;
    end

    // Whole registers, with the bits outside their fields reading zero
    offsets.delete();
    for (int index = 0; index < esn_header_fields(); index++) begin
      name = esn_header_field(index, offset, mask, sensor_only, others_zero);
      if ((sensor_only != 0 && !sensor) || others_zero == 0) continue;
      if (offsets.size() == 0 || offsets[$] != offset) offsets.push_back(offset);
    end
    foreach (offsets[index]) begin
      bits = header_register_bits(offsets[index], sensor);
      reg_write(offsets[index], '1);
      reg_read(offsets[index], value);
      if (value != bits)
        tb_error($sformatf("register 0x%03x written with all ones reads 0x%08x, its header fields are 0x%08x",
                           offsets[index], value, bits));
      reg_write(offsets[index], '0);
    end

    // The interrupt bits of the top
    irq_bits = sensor ? esn_header_value(HeaderIrqSensorBits) : esn_header_value(HeaderIrqMemBits);
    bits = header_register_bits(header_offset("IRQ_ENABLE"), sensor);
    if (bits != irq_bits)
      tb_error($sformatf("IRQ_ENABLE fields 0x%08x against the implemented bits 0x%08x of the header", bits,
                         irq_bits));

    // Enable of the binner, seen in its own bit and in SWEEPING
    if (sensor) begin
      reg_write(header_offset("BIN_CTRL"), esn_header_value(HeaderBinEnable));
      reg_read(header_offset("BIN_STATUS"), value);
      if ((value & esn_header_value(HeaderBinSweeping)) == 0)
        tb_error($sformatf("BIN_STATUS 0x%08x right after ENABLE, SWEEPING clear", value));
      reg_expect(header_offset("BIN_CTRL"), esn_header_value(HeaderBinEnable), '1, "BIN_CTRL after ENABLE");
      repeat (200) @(posedge clk_i);
      reg_expect(header_offset("BIN_STATUS"), '0, esn_header_value(HeaderBinSweeping), "BIN_STATUS after the sweep");
      reg_write(header_offset("BIN_CTRL"), '0);
      reg_expect(header_offset("BIN_CTRL"), '0, '1, "BIN_CTRL after clearing ENABLE");
    end
    $display("[%0d] register header: %0d registers and fields checked", cycle, checked);
  endtask
