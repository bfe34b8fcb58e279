// ----------------------------------------------------------------------------
// hfs_demod_load_if.sv : load progress, measurements and gain
// ----------------------------------------------------------------------------

interface hfs_demod_load_if;
  import hfs_demod_pkg::*;

  // Intake state
  logic                            input_busy;
  logic                            draining;
  logic                            length_error;

  // Load end and measurements, held from done until the next start
  logic                            done;
  logic                            noise_zero;
  logic                            noise_fallback;
  logic        [     ENERGY_W-1:0] energy;
  logic        [     WEIGHT_W-1:0] weight;
  logic        [      POWER_W-1:0] power;
  logic        [PILOT_COUNT_W-1:0] pilots;
  logic        [       GAIN_W-1:0] gain;
  logic signed [ GAIN_SHIFT_W-1:0] gain_shift;

  modport intake(output input_busy, output draining, output length_error);

  modport backend(
      output done,
      output noise_zero,
      output noise_fallback,
      output energy,
      output weight,
      output power,
      output pilots,
      output gain,
      output gain_shift
  );

  modport regs(
      input input_busy,
      input draining,
      input length_error,
      input done,
      input noise_zero,
      input noise_fallback,
      input energy,
      input weight,
      input power,
      input pilots,
      input gain,
      input gain_shift
  );

  modport emitter(input gain, input gain_shift);

endinterface
