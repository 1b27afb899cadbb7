// One wrapper per top-level test, so that each prints PASS with its own name

module top_uniform;
  rhm_tb #(.TEST("top_uniform")) tb ();
endmodule

module top_epoch_edge;
  rhm_tb #(.TEST("top_epoch_edge")) tb ();
endmodule

module top_half_double_r1;
  rhm_tb #(.TEST("top_half_double_r1")) tb ();
endmodule

module top_half_double_r2;
  rhm_tb #(.TEST("top_half_double_r2")) tb ();
endmodule

module top_many_sided;
  rhm_tb #(.TEST("top_many_sided")) tb ();
endmodule

module top_wave;
  rhm_tb #(.TEST("top_wave")) tb ();
endmodule

module top_meta_errors;
  rhm_tb #(.TEST("top_meta_errors")) tb ();
endmodule

module top_thresholds;
  rhm_tb #(.TEST("top_thresholds")) tb ();
endmodule

module top_refresh_modes;
  rhm_tb #(.TEST("top_refresh_modes")) tb ();
endmodule

module top_fgr;
  rhm_tb #(.TEST("top_fgr")) tb ();
endmodule

module top_reset_warm;
  rhm_tb #(.TEST("top_reset_warm")) tb ();
endmodule

module top_reset_cold;
  rhm_tb #(.TEST("top_reset_cold")) tb ();
endmodule

module top_dr03;
  rhm_tb #(.TEST("top_dr03")) tb ();
endmodule

module top_dr05;
  rhm_tb #(.TEST("top_dr05")) tb ();
endmodule

module top_dr08;
  rhm_tb #(.TEST("top_dr08")) tb ();
endmodule

module top_dr09;
  rhm_tb #(.TEST("top_dr09")) tb ();
endmodule

module top_dr10;
  rhm_tb #(.TEST("top_dr10")) tb ();
endmodule

module top_dr11;
  rhm_tb #(.TEST("top_dr11")) tb ();
endmodule
