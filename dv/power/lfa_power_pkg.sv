// Measurement window shared by the clock-gate monitors

package lfa_power_pkg;

  bit measure;

endpackage
