// Frame facts for the relay checker beside the two first-path results.
interface eu_relay_if;
  import eu_pkg::*;

  // preamble CIR, valid from its first-path job to the next detection
  logic [$clog2(ACC_SYMS_MAX+1)-1:0] acc_syms;  // nonzero symbols accumulated

  // STS correlator, valid with sts_done until the next frame
  logic                              sts_done;  // one pulse, the STS job follows
  logic [             STS_POS_W-1:0] lead;  // samples from the window start to the reference path
  logic [          STS_PULSES_W-1:0] pulses;  // pulses correlated
  logic                              sts_sat;

  // frame timer, valid from the SFD until the next detection
  logic                              sfd_offset_hit;  // the search per chip offset found the SFD
  logic [          SFD_OFFSET_W-1:0] sfd_offset;  // chips from the reference path to that SFD

  // frame timer, one-cycle pulses
  logic                              detect;  // a new frame was acquired
  logic                              frame_end;  // a detected frame ended without an STS job
  logic                              frame_sfd;  // with frame_end, its SFD had been found

  modport pcir(output acc_syms);
  modport corr(output sts_done, lead, pulses, sts_sat);
  modport timer(output sfd_offset_hit, sfd_offset, detect, frame_end, frame_sfd);
  modport relay(
      input acc_syms, sts_done, lead, pulses, sts_sat, sfd_offset_hit, sfd_offset, detect,
      frame_end, frame_sfd
  );
endinterface
