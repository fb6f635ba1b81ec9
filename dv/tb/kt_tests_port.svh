// Top-level tests of faults seen at the ports of kt_dma, time interval and the sequencer's checks

class kt_test_list_port;
  static function kt_test create(string name, kt_env env);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
