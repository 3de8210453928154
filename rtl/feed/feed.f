rtl/feed/jm_feed_reader.sv
rtl/feed/jm_feed_launch.sv
rtl/feed/jm_feed_skew.sv
rtl/feed/jm_feed.sv
