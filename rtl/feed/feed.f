rtl/feed/jm_feed_pkg.sv
rtl/feed/jm_feed_walk.sv
rtl/feed/jm_feed_reader.sv
rtl/feed/jm_feed_pick.sv
rtl/feed/jm_feed_wt.sv
rtl/feed/jm_feed_wtcol.sv
rtl/feed/jm_feed_tpose.sv
rtl/feed/jm_feed_launch.sv
rtl/feed/jm_feed_skew.sv
rtl/feed/jm_feed.sv
