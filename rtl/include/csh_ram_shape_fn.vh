// ============================================================================
// csh_ram_shape_fn.vh
// Macro geometry lookup for the RAM wrappers
// ============================================================================

// Words per macro, 0 for the flop array or an unknown code
function integer csh_shape_words;
  input integer shape;
  begin
    case (shape)
      CSH_SHAPE_RAM7_256X256: csh_shape_words = 256;
      CSH_SHAPE_RAM7_64X256:  csh_shape_words = 64;
      CSH_SHAPE_RAM7_256X32:  csh_shape_words = 256;
      CSH_SHAPE_RAM7_256X34:  csh_shape_words = 256;
      CSH_SHAPE_RAM7_128X64:  csh_shape_words = 128;
      CSH_SHAPE_RAM7_2048X39: csh_shape_words = 2048;
      CSH_SHAPE_RAM7_64X21:   csh_shape_words = 64;
      CSH_SHAPE_RAM7_64X25:   csh_shape_words = 64;
      CSH_SHAPE_RAM7_64X28:   csh_shape_words = 64;
      CSH_SHAPE_RAM_256X128:  csh_shape_words = 256;
      CSH_SHAPE_RAM_256X64:   csh_shape_words = 256;
      CSH_SHAPE_RAM_512X8:    csh_shape_words = 512;
      CSH_SHAPE_RAM_32X46:    csh_shape_words = 32;
      CSH_SHAPE_RAM_64X20:    csh_shape_words = 64;
      CSH_SHAPE_RAM_64X22:    csh_shape_words = 64;
      CSH_SHAPE_RF_128X64:    csh_shape_words = 128;
      CSH_SHAPE_RF_64X64:     csh_shape_words = 64;
      CSH_SHAPE_RF_32X46:     csh_shape_words = 32;
      default:                csh_shape_words = 0;
    endcase
  end
endfunction

// Bits per macro row, 0 for the flop array or an unknown code
function integer csh_shape_bits;
  input integer shape;
  begin
    case (shape)
      CSH_SHAPE_RAM7_256X256: csh_shape_bits = 256;
      CSH_SHAPE_RAM7_64X256:  csh_shape_bits = 256;
      CSH_SHAPE_RAM7_256X32:  csh_shape_bits = 32;
      CSH_SHAPE_RAM7_256X34:  csh_shape_bits = 34;
      CSH_SHAPE_RAM7_128X64:  csh_shape_bits = 64;
      CSH_SHAPE_RAM7_2048X39: csh_shape_bits = 39;
      CSH_SHAPE_RAM7_64X21:   csh_shape_bits = 21;
      CSH_SHAPE_RAM7_64X25:   csh_shape_bits = 25;
      CSH_SHAPE_RAM7_64X28:   csh_shape_bits = 28;
      CSH_SHAPE_RAM_256X128:  csh_shape_bits = 128;
      CSH_SHAPE_RAM_256X64:   csh_shape_bits = 64;
      CSH_SHAPE_RAM_512X8:    csh_shape_bits = 8;
      CSH_SHAPE_RAM_32X46:    csh_shape_bits = 46;
      CSH_SHAPE_RAM_64X20:    csh_shape_bits = 20;
      CSH_SHAPE_RAM_64X22:    csh_shape_bits = 22;
      CSH_SHAPE_RF_128X64:    csh_shape_bits = 64;
      CSH_SHAPE_RF_64X64:     csh_shape_bits = 64;
      CSH_SHAPE_RF_32X46:     csh_shape_bits = 46;
      default:                csh_shape_bits = 0;
    endcase
  end
endfunction

// Single-port macro codes
function integer csh_shape_is_sp;
  input integer shape;
  begin
    csh_shape_is_sp = ((shape >= CSH_SHAPE_RAM7_256X256) && (shape <= CSH_SHAPE_RAM_64X22)) ? 1 : 0;
  end
endfunction

// One-read one-write macro codes
function integer csh_shape_is_rf;
  input integer shape;
  begin
    csh_shape_is_rf = ((shape >= CSH_SHAPE_RF_128X64) && (shape <= CSH_SHAPE_RF_32X46)) ? 1 : 0;
  end
endfunction
