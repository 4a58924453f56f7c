// Reference model imports
import "DPI-C" function chandle akb_model_dpi_new(input int max_width_mbs, input int cabac_en,
                                                  input int transform_8x8_en, input int high422_en);
import "DPI-C" function void akb_model_dpi_push_beat(input chandle m, input bit [255:0] beat, input bit last);
import "DPI-C" function int akb_model_dpi_nal_ready(input chandle m);
import "DPI-C" function int akb_model_dpi_nal_len(input chandle m);
import "DPI-C" function byte unsigned akb_model_dpi_nal_byte(input chandle m, input int index);
import "DPI-C" function int akb_model_dpi_nal_tag(input chandle m);
import "DPI-C" function int akb_model_dpi_nal_aborted(input chandle m);
import "DPI-C" function int akb_model_dpi_nal_min_len(input chandle m);
import "DPI-C" function void akb_model_dpi_nal_pop(input chandle m);
import "DPI-C" function int akb_model_dpi_stat_ready(input chandle m);
import "DPI-C" function longint unsigned akb_model_dpi_stat_peek(input chandle m);
import "DPI-C" function int unsigned akb_model_dpi_stat_min_bytes(input chandle m);
import "DPI-C" function void akb_model_dpi_stat_pop(input chandle m);
import "DPI-C" function int unsigned akb_model_dpi_err_sticky(input chandle m);
import "DPI-C" function int unsigned akb_model_dpi_err_count(input chandle m);
import "DPI-C" function int unsigned akb_model_dpi_err_first(input chandle m);
import "DPI-C" function int unsigned akb_model_dpi_err_first_mb(input chandle m);
import "DPI-C" function int unsigned akb_model_dpi_err_first_ingress(input chandle m);
import "DPI-C" function int unsigned akb_model_dpi_err_first_ingress_mb(input chandle m);
import "DPI-C" function int unsigned akb_model_dpi_err_first_coder(input chandle m);
import "DPI-C" function int unsigned akb_model_dpi_err_first_coder_mb(input chandle m);
import "DPI-C" function void akb_model_dpi_clear_errors(input chandle m);
import "DPI-C" function void akb_model_dpi_reset(input chandle m);
import "DPI-C" function longint unsigned akb_model_dpi_count(input chandle m, input string name);
import "DPI-C" function void akb_model_dpi_clear_count(input chandle m, input string name);
import "DPI-C" function void akb_model_dpi_free(input chandle m);
