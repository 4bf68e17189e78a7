// Coverage of the test plan's corner cases, fault sources, modes and illegal forms.
module hlsc_tb_cover
  import hlsc_tb_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  typedef enum int {
    CORNER_MISMATCH_IRQ,   // mismatch while an interrupt is pending
    CORNER_SB_FULL_WERR,   // rollback with a full store buffer and a write error
    CORNER_SLOT1_ONLY,     // only slot 1 of a pair fails
    CORNER_SEQ_WRAP,       // sequence numbers wrap
    CORNER_WFI_NMI         // one core in WFI while the other takes an NMI
  } corner_e;

  typedef enum int {
    FORM_READ_LEN,
    FORM_READ_SIZE,
    FORM_READ_ALIGN,
    FORM_WRITE_LEN,
    FORM_WRITE_SIZE,
    FORM_WRITE_ALIGN,
    FORM_WRITE_STRB,
    FORM_WRITE_LAST
  } form_e;

  covergroup cg_fault with function sample(int source, int mode);
    cp_source: coverpoint source {
      bins compare      = {0};
      bins timing       = {1};
      bins load_address = {2};
      bins lead_bus     = {3};
      bins replay       = {4};
      bins write_error  = {5};
      bins halt_timeout = {6};
    }
    cp_mode: coverpoint mode {
      bins split    = {0};
      bins detect   = {1};
      bins rollback = {2};
    }
    x_source_mode: cross cp_source, cp_mode;
  endgroup

  covergroup cg_mode with function sample(int mode, int latency);
    cp_mode: coverpoint mode {
      bins split    = {0};
      bins detect   = {1};
      bins rollback = {2};
    }
    cp_latency: coverpoint latency {
      bins minimum = {8};
      bins short_l = {[9:63]};
      bins reset_l = {64};
      bins long_l  = {[65:255]};
      bins maximum = {256};
    }
    x_mode_latency: cross cp_mode, cp_latency;
  endgroup

  covergroup cg_corner with function sample(corner_e corner);
    cp_corner: coverpoint corner {
      bins mismatch_irq = {CORNER_MISMATCH_IRQ};
      bins sb_full_werr = {CORNER_SB_FULL_WERR};
      bins slot1_only   = {CORNER_SLOT1_ONLY};
      bins seq_wrap     = {CORNER_SEQ_WRAP};
      bins wfi_nmi      = {CORNER_WFI_NMI};
    }
  endgroup

  covergroup cg_form with function sample(form_e form);
    cp_form: coverpoint form {
      bins read_len    = {FORM_READ_LEN};
      bins read_size   = {FORM_READ_SIZE};
      bins read_align  = {FORM_READ_ALIGN};
      bins write_len   = {FORM_WRITE_LEN};
      bins write_size  = {FORM_WRITE_SIZE};
      bins write_align = {FORM_WRITE_ALIGN};
      bins write_strb  = {FORM_WRITE_STRB};
      bins write_last  = {FORM_WRITE_LAST};
    }
  endgroup

  // Lead reads accepted just before or in the first cycle of a rollback halt
  covergroup cg_halt_read with function sample(int bin);
    cp_read: coverpoint bin {
      bins device_before2   = {0};
      bins device_before1   = {1};
      bins device_at        = {2};
      bins ordinary_before2 = {3};
      bins ordinary_before1 = {4};
      bins ordinary_at      = {5};
    }
  endgroup

  cg_fault  fault_cov  = new();
  cg_mode   mode_cov   = new();
  cg_corner corner_cov = new();
  cg_form   form_cov   = new();
  cg_halt_read halt_read_cov = new();

  longint faults_seen;
  longint corner_seen[5];
  longint halt_read_seen[6];
  int     last_mode = -1;
  int     last_latency = -1;

  function automatic void sample_form(form_e form);
    form_cov.sample(form);
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      longint faults;
      longint now_count[5];
      int     mode;
      int     latency;

      faults = model_count(N_FAULTS);
      if (faults != faults_seen) begin
        fault_cov.sample(int'(model_count(N_LAST_FAULT_SRC)), int'(model_count(N_LAST_FAULT_MODE)));
        faults_seen = faults;
      end

      mode    = int'(model_count(N_MODE));
      latency = int'(model_count(N_LATENCY));
      if (mode != last_mode || latency != last_latency) begin
        mode_cov.sample(mode, latency);
        last_mode    = mode;
        last_latency = latency;
      end

      now_count[CORNER_MISMATCH_IRQ] = model_count(N_MISMATCH_IRQ);
      now_count[CORNER_SB_FULL_WERR] = model_count(N_HALT_WERR);
      now_count[CORNER_SLOT1_ONLY]   = model_count(N_SLOT1_ONLY);
      now_count[CORNER_SEQ_WRAP]     = model_count(N_WRAPS);
      now_count[CORNER_WFI_NMI]      = model_count(N_WFI_NMI);
      for (int corner = 0; corner < 5; corner++) begin
        if (now_count[corner] != corner_seen[corner]) corner_cov.sample(corner_e'(corner));
        corner_seen[corner] = now_count[corner];
      end

      for (int bin = 0; bin < 6; bin++) begin
        longint reads;
        reads = model_count(counter_e'(int'(N_HALT_SE_READS_BEFORE2) + bin));
        if (reads != halt_read_seen[bin]) halt_read_cov.sample(bin);
        halt_read_seen[bin] = reads;
      end
    end
  end

endmodule
