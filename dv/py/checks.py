"""Runner shared by the NumPy checks: every test_ function of a module, one line each."""


def run_tests(namespace):
    failures = 0
    for name, function in sorted(namespace.items()):
        if name.startswith("test_") and callable(function):
            try:
                function()
                print(f"PASS {name}")
            except Exception as error:  # noqa: BLE001
                failures += 1
                print(f"FAIL {name}: {error!r}")
    print("TEST PASSED" if failures == 0 else f"TEST FAILED ({failures})")
    return 1 if failures else 0
