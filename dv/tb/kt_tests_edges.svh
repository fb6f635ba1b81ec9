// Top-level tests of switch waits, ring changes and time interval edges

class kt_test_list_edges;
  static function kt_test create(string name, kt_env env);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
