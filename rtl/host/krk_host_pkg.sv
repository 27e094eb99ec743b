// Host register bus targets

package krk_host_pkg;

  import krk_pkg::*;

  // Register bus targets behind the host, one per unit port
  localparam int TGT_TIMEBASE = 0;
  localparam int TGT_INGRESS = TGT_TIMEBASE + 1;
  localparam int TGT_NCO = TGT_INGRESS + N_FEEDLINES;
  localparam int TGT_READOUT = TGT_NCO + 1;
  localparam int TGT_ROUTER = TGT_READOUT + 1;
  localparam int TGT_LINK = TGT_ROUTER + 1;
  localparam int TGT_DMA = TGT_LINK + 1;
  localparam int TGT_CAPTURE = TGT_DMA + 1;
  localparam int TGT_SEQUENCER = TGT_CAPTURE + 1;
  localparam int TGT_IMEM = TGT_SEQUENCER + N_SEQUENCERS;
  localparam int TGT_WEIGHTS = TGT_IMEM + N_SEQUENCERS;
  localparam int TGT_CAPTURE_DATA = TGT_WEIGHTS + 1;
  localparam int N_TARGETS = TGT_CAPTURE_DATA + 1;

  typedef logic [N_TARGETS-1:0] target_mask_t;

  // Window sizes in bytes
  localparam int PAGE_SIZE = 'h1000;
  localparam int CAPTURE_DATA_SIZE = 'h8000;

  // Targets that exist in every build
  function automatic target_mask_t control_targets();
    target_mask_t mask;
    mask = '0;
    mask[TGT_TIMEBASE] = 1'b1;
    mask[TGT_ROUTER] = 1'b1;
    mask[TGT_LINK] = 1'b1;
    mask[TGT_DMA] = 1'b1;
    for (int s = 0; s < N_SEQUENCERS; s++) begin
      mask[TGT_SEQUENCER+s] = 1'b1;
      mask[TGT_IMEM+s] = 1'b1;
    end
    return mask;
  endfunction

  // Targets of the readout subsystem
  function automatic target_mask_t readout_targets();
    target_mask_t mask;
    mask = '0;
    for (int f = 0; f < N_FEEDLINES; f++) begin
      mask[TGT_INGRESS+f] = 1'b1;
    end
    mask[TGT_NCO] = 1'b1;
    mask[TGT_READOUT] = 1'b1;
    mask[TGT_WEIGHTS] = 1'b1;
    mask[TGT_CAPTURE] = 1'b1;
    mask[TGT_CAPTURE_DATA] = 1'b1;
    return mask;
  endfunction

endpackage
