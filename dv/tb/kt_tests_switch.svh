// Top-level tests of paired channels that switch together

class kt_test_list_switch;
  static function kt_test create(string name, kt_env env);
    case (name)
      default: return null;
    endcase
  endfunction
endclass
