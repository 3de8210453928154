rtl/sb/jm_sb.sv
