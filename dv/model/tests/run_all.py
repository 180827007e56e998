#!/usr/bin/env python3
import importlib
import pathlib
import sys
import traceback

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))


def main():
    passed = failed = 0
    for path in sorted(HERE.glob("test_*.py")):
        try:
            module = importlib.import_module(path.stem)
        except Exception:
            traceback.print_exc()
            print(f"FAIL {path.stem} (import)")
            failed += 1
            continue
        for name in sorted(dir(module)):
            test = getattr(module, name)
            if not name.startswith("test_") or not callable(test):
                continue
            try:
                test()
            except Exception:
                traceback.print_exc()
                print(f"FAIL {path.stem}.{name}")
                failed += 1
            else:
                print(f"ok   {path.stem}.{name}")
                passed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
