// Top-level tests of ratio pairing across switches and stops

class kt_test_list_ratio;
  static function kt_test create(string name, kt_env env);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
