// Top-level tests of ratio pairing when a pair's settings change

class kt_test_list_pairing;
  static function kt_test create(string name, kt_env env);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
